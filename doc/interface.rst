Husum-IFU interface specification
=================================

Husum-IFU delivers decoded RV64GC micro-ops to rename in program order, as
predicted, and repairs itself when the backend redirects it. This document
gives what is seen at the ports of ``hf_ifu`` and at the ports of the
predictor units that the testbench monitors. It is the reference for the
transaction-level models and the tests. Field positions and numeric codes are
defined once, in ``rtl/include/hf_defs.vh``, and are repeated here only where
a rule needs them.

All ports are synchronous to ``clk``. A transfer on a valid/ready pair happens
in a cycle where both are high. Build P is described. Build E differs in the
widths, register values and counters given under Build E below.

Terms
-----

Window
   The naturally aligned 32-byte region of a fetch address, 16 parcels of
   16 bits. Parcel offsets (0 to 15) are window-relative.

Fetch block
   A run of parcels of one window, from a start parcel to an end parcel
   inclusive. The end is the last parcel of the block's exit instruction when
   the block ends in a predicted-taken control transfer. Otherwise it is the
   last parcel of the block's second control transfer when the BTB marks the
   block as cut, and parcel 15 when it does not. An instruction belongs to
   the block in which its first parcel lies.

Fall-through
   The address after the end of a not-taken block,
   ``{a[47:5], 5'b0} + 2 * (end + 1)`` for a block starting at ``a``. It is
   the next window after parcel 15 and lies inside the window after a cut.

FTQ pointer
   A 7-bit value ``{wrap, index}`` with index 0 to 47 naming a fetch target
   queue entry. Pointer ``a`` is younger than ``b`` when
   ``a.wrap != b.wrap ? a.index < b.index : a.index > b.index``.
   The rule holds for pointers less than 48 apart. A full queue holds two
   pointers exactly 48 apart (the oldest held entry and the enqueue
   pointer), and of those the enqueue pointer is the younger.

Control-transfer kind (CFI)
   ``NONE`` 0, ``BR`` 1 (conditional branch), ``JAL`` 2 (jal without link),
   ``CALL`` 3 (jal with rd x1 or x5), ``JALR`` 4 (jalr that is neither call
   nor return), ``ICALL`` 5 (jalr with rd x1 or x5), ``RET`` 6 (jalr with rd
   not a link register and rs1 x1 or x5). Compressed forms take the kind of
   their expansion. A jalr whose rd and rs1 are both link registers is an
   ``ICALL``.

Ports of hf_ifu
---------------

Clock, reset and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================  ======  =====  ==================================================
Port               Dir     Width  Description
=================  ======  =====  ==================================================
clk                in      1      Clock, 400 MHz target
rst_n              in      1      Synchronous reset, active low
reset_pc           in      64     First fetch address after reset; held stable
priv               in      2      Privilege of fetch (0 U, 1 S, 3 M)
satp               in      64     MODE[63:60], ASID[59:44], PPN[43:0]
context_switch     in      1      Pulse; requests a predictor flush when enabled
=================  ======  =====  ==================================================

``priv`` and ``satp`` may change only in a cycle in which a flush or restart
redirect is presented, or while no fetch block is outstanding. Instruction
fetch is untranslated in machine mode and in Bare mode.

Rename port
~~~~~~~~~~~

=================  ======  =========  ==============================================
Port               Dir     Width      Description
=================  ======  =========  ==============================================
m_uop_valid        out     8          Lane valid; valid lanes are contiguous from 0
m_uop_ready        in      1          Rename accepts every valid lane
m_uop_data         out     8 x 137    Lane ``i`` at bits ``[137*i +: 137]``
=================  ======  =========  ==============================================

A group is transferred when ``m_uop_ready`` is high and at least one lane is
valid. While ``m_uop_ready`` is low the group is held unchanged unless a
redirect arrives or a fence is accepted, either of which may withdraw it. Lane 0 is the oldest micro-op.
Micro-ops appear in program order as predicted. A group may hold micro-ops of
several blocks.

Micro-op format
~~~~~~~~~~~~~~~

Every instruction becomes exactly one micro-op.

==============  =======  ========================================================
Field           Bits     Meaning
==============  =======  ========================================================
pc              47:0     Address of the instruction's first parcel (sign-extend bit 47,
                         except in a fetch-fault micro-op)
ftq             54:48    FTQ pointer of the block the instruction belongs to
op              62:55    Operation code (``HF_OP_*``); 254 for a fault
rd              68:63    Destination; bit 5 selects the floating-point file
rs1             74:69    Source 1; bit 5 selects the floating-point file
rs2             80:75    Source 2; bit 5 selects the floating-point file
rs3             86:81    Source 3 (fused multiply-add only)
rd_en           87       rd is written (never set for x0)
rs1_en          88       The format has an rs1 operand (set for x0 too)
rs2_en          89       The format has an rs2 operand (set for x0 too)
rs3_en          90       The format has an rs3 operand
imm             122:91   Immediate, see below
rm              125:123  Floating-point rounding mode field of the instruction
rvc             126      The instruction was compressed
cfi             129:127  Control-transfer kind
pred_taken      130      The instruction is its block's predicted-taken exit, or a
                         straddling transfer predicted taken by the next block
xcpt            131      Fault micro-op
cause           135:132  1 access fault, 2 illegal instruction, 12 page fault
tval_next       136      The fault lies in the instruction's second parcel
==============  =======  ========================================================

The immediate is the sign-extended 32-bit immediate of the base-ISA format
(I, S, B, U with the low 12 bits zero, J). For shifts it is the shift amount.
For CSR instructions ``imm[11:0]`` is the CSR address and ``imm[31:12]`` is
zero, and the 5-bit immediate of the ``*I`` forms is placed in the ``rs1``
field with ``rs1_en`` low. For ``FENCE`` it holds ``fm``, ``pred`` and
``succ`` in bits 11:0 as encoded, with bits 31:12 zero. For atomics
``imm[1:0]`` is ``{aq, rl}``. ``rs2`` and ``rs2_en`` are zero where the rs2
field of the encoding selects the operation (FSQRT, FCVT, FMV, FCLASS, LR).
Compressed instructions carry the fields of their 32-bit expansion. Unused
fields are zero.

For an instruction whose fetch failed, ``op`` is 254, ``xcpt`` is set and
``cause`` is 1 or 12. Its ``imm[15:0]`` holds bits 63:48 of the
instruction's address and ``imm[31:16]`` is zero, so the address is
``{imm[15:0], pc}``. Every other field of a fetch-fault micro-op is zero.
The trap value is that address, or that address plus 2 when ``tval_next`` is
set. For an illegal encoding ``op`` is 254, ``xcpt`` is set, ``cause`` is 2
and ``imm`` holds the raw instruction bits (16 bits zero-extended for a
compressed encoding). An encoding of 48 bits or more is an illegal
instruction of 32 bits: ``imm`` holds its first 32 bits, and the next
instruction starts 4 bytes later. A fetch fault (cause 1 or 12) ends its block, so its micro-op is
the last of the block that is delivered. An illegal-instruction micro-op does
not end its block; the instructions after it are delivered as predicted. Decoding follows the RISC-V unprivileged specification for RV64GC
(I, M, A, F, D, C, Zicsr, Zifencei) plus ``MRET``, ``SRET``, ``WFI`` and
``SFENCE.VMA``. Encodings reserved in the specification are illegal, and so
are the static rounding modes 101 and 110. ``FENCE`` and ``FENCE.I`` ignore
their unused register and immediate fields. ``rm`` is zero for
floating-point operations without a rounding mode.

Backend redirect
~~~~~~~~~~~~~~~~

=====================  ======  =====  ============================================
Port                   Dir     Width  Description
=====================  ======  =====  ============================================
s_redirect_valid       in      1      Redirect this cycle; always accepted
s_redirect_kind        in      2      0 mispredict, 1 replay, 2 flush, 3 restart
s_redirect_ptr         in      7      Block of the redirecting instruction
s_redirect_offset      in      4      Window parcel of the instruction's first parcel
s_redirect_rvc         in      1      The instruction is compressed
s_redirect_first       in      1      The instruction is the first of its block
s_redirect_cfi         in      3      Kind of the instruction (mispredict only)
s_redirect_taken       in      1      Resolved direction (mispredict only)
s_redirect_target      in      64     Next fetch address
=====================  ======  =====  ============================================

A mispredict names a control-transfer instruction whose direction or target
differed from the prediction. The named block is rewritten to end at that
instruction with the resolved outcome, every younger block is discarded, and
fetch restarts at ``s_redirect_target`` (the resolved target, or the
fall-through address when not taken). Mispredicts may arrive in any order;
an older one arriving after a younger one simply repairs from the older block.

A mispredict of a straddling transfer names its own block ``A`` at parcel 15
with ``s_redirect_rvc`` clear. When the block after ``A`` starts at parcel 0,
the front end applies the redirect to that block ``B`` instead: ``B`` is
rewritten to end at parcel 0 with the resolved outcome, ``A`` is kept as it
is, and the first new block takes the pointer after ``B``. ``B`` then holds
no micro-op. Otherwise ``A`` is rewritten to end at parcel 15.

A replay names an instruction to be fetched again. A flush does the same and
may be raised only when every older block has been committed. If
``s_redirect_first`` is set, the named block is discarded together with every
younger block and the new block reuses its pointer. Otherwise the named block
is cut to end before the instruction, not taken, and the new block starts at
``s_redirect_target`` in the next pointer.

A restart names no block. Every block is discarded, history and return stack
are cleared, and fetch starts at ``s_redirect_target``. A restart in the
first cycle after reset replaces ``reset_pc``.

A redirect target must be 2-byte aligned. A target that is not a valid fetch
address is handled as described under invalid fetch addresses below.

The backend sends at most one redirect per cycle, and a redirect never names
a block that an earlier redirect discarded. Micro-ops delivered in the cycle
a redirect is presented, and later micro-ops of discarded blocks, are not
valid at rename.

Block commit
~~~~~~~~~~~~

=================  ======  =====  ============================================
Port               Dir     Width  Description
=================  ======  =====  ============================================
s_commit_valid     in      1      The named block has retired
s_commit_ptr       in      7      Oldest uncommitted block
=================  ======  =====  ============================================

Blocks are committed one per cycle in FTQ order, each once, after all of
their micro-ops have retired. A commit may name a block that a redirect in the
same cycle rewrites; the commit then uses the rewritten end. A commit never
names a block discarded by a redirect. Training of the predictors follows
commit and is not visible at these ports.

A block that ends at parcel 0 after a straddling transfer holds no micro-op.
This is the case after a micro-op of a straddling transfer with
``pred_taken`` set, and after a mispredict of one that the front end applied
to the next block. The backend commits such a block right after the block of
the straddling transfer, once that block has been committed. Its pointer is
the one after the transfer's pointer, and the next micro-op delivered carries
the pointer after it. Every other block holds at least one micro-op.

Fences
~~~~~~

=====================  ======  =====  ============================================
Port                   Dir     Width  Description
=====================  ======  =====  ============================================
s_fence_valid          in      1      Fence request; held until accepted
s_fence_ready          out     1      The fence has completed
s_fence_kind           in      1      0 ``fence.i``, 1 ``sfence.vma``
s_fence_addr_valid     in      1      ``sfence.vma`` with rs1 not x0
s_fence_addr           in      64     Virtual address of rs1
s_fence_asid_valid     in      1      ``sfence.vma`` with rs2 not x0
s_fence_asid           in      16     ASID of rs2
=====================  ======  =====  ============================================

On acceptance of a fence, fetch, decode and the micro-op cache fill path are
emptied and fetch is held. ``fence.i`` invalidates every icache line and the
micro-op cache, and marks every busy miss buffer, including one allocated in
the same cycle, so that it installs nothing. ``sfence.vma`` invalidates the
matching ITLB entries (all; by address; by ASID keeping global pages; or by
address and ASID keeping global pages), marks walks in flight so that their
responses are dropped, and invalidates the micro-op cache. ``s_fence_ready``
is then asserted for one cycle. Fetch stays held until the next backend
redirect, which the backend sends after the fence (normally a flush to the
instruction after the fence). No micro-op fetched before the fence is
delivered after it.

Page-table walker
~~~~~~~~~~~~~~~~~

=====================  ======  =====  ============================================
Port                   Dir     Width  Description
=====================  ======  =====  ============================================
m_ptw_req_valid        out     1      Walk request
m_ptw_req_ready        in      1      Walker accepts
m_ptw_req_id           out     1      Request tag; at most one walk per tag
m_ptw_req_vpn          out     36     VA[47:12]
s_ptw_rsp_valid        in      1      Response; always accepted
s_ptw_rsp_id           in      1      Tag of the answered request
s_ptw_rsp_status       in      2      0 success, 1 page fault, 2 access fault
s_ptw_rsp_level        in      2      Leaf level: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
s_ptw_rsp_pte          in      64     Leaf PTE
=====================  ======  =====  ============================================

The walker uses ``satp`` as it stands. At most two walks are outstanding and
responses may come in either order. A walk still in flight when ``satp``
MODE or ASID changes installs nothing: its response is dropped, and a block
waiting on it is walked again under the new ``satp``. A fetch after the
change is therefore never translated through a walk of the previous address
space. A block whose walk is answered with a fault becomes a fault micro-op
and its page is not walked again for it. A later block of the same page is
walked again, because a faulting walk installs nothing. A successful
response carries a leaf PTE with V set; the ITLB checks X and U against
``priv`` itself, and a failed check is a page fault. Accessed and dirty bits
are the walker's concern.

AXI4 read master
~~~~~~~~~~~~~~~~

The icache refills over an AXI4 read channel with 44-bit addresses and
128-bit data. Every request is a 4-beat INCR burst of 16-byte beats
(``ARLEN`` 3, ``ARSIZE`` 4, ``ARBURST`` 1) to a 64-byte aligned address,
with ``ARCACHE`` 4'b0010 and ``ARPROT`` 3'b100 (instruction, secure,
unprivileged). Each of the eight miss buffers uses its own ``ARID``, so at
most one burst per ID is outstanding. R beats of different IDs may
interleave. ``RREADY`` is high whenever the master is out of reset.

An ``RRESP`` of SLVERR or DECERR on any beat installs nothing. Every block
waiting on that line is delivered as one access-fault micro-op at its first
instruction in the line (cause 1).

A block that waits for a refill takes its instructions from the miss buffer,
so installs into the same set after its refill cannot make it miss again.
The oldest block in fetch that waits on a line leaves the fetch stage, for
predecode or from the micro-op cache, at most 12 cycles after the last R beat
of that line. Cycles in which predecode does not accept a block are not
counted, nor are cycles in which the block has hit in the micro-op cache and
waits to be delivered. A block whose translation has been replaced in the
ITLB in the meantime is walked again first and is exempt. With no other
traffic the block leaves the fetch stage 4 cycles after the last beat, and
its first micro-op reaches rename 8 cycles after it.

Fetch-directed prefetch
~~~~~~~~~~~~~~~~~~~~~~~

While CTRL[2] is set, the front end reads ahead the lines of predicted
blocks that fetch has not taken yet, among the 16 blocks that follow the
last block taken by fetch. A prefetch uses the same bursts as a demand
miss (one of the eight ``ARID`` values each) and installs its line without
delivering anything. A demand access to a line that is being prefetched
waits for that burst and issues none of its own. Prefetch keeps at least one
miss buffer free for demand misses and probes a line only in cycles in which
fetch does not read the icache tags.

Prefetch translates through the ITLB entries only. It never sends a walker
request, never produces a fault micro-op and never goes past the first block
whose page the ITLB does not translate, until a walk completes. It stops at
every redirect and during a fence and resumes from the blocks that follow
the redirect. A line is never prefetched twice in a row. With CTRL[2] clear,
every burst on the AXI port is for a line of a block that fetch has taken.

APB slave
~~~~~~~~~

APB4 with a 12-bit address, 32-bit data, no wait states (``PREADY`` high in
the access phase) and no strobes. Reads of write-only fields return zero.
A write to an unmapped address or to a read-only register completes with
``PSLVERR`` and changes nothing. A read of an unmapped address returns zero
with ``PSLVERR``. A read returns the register as it stands in the access
phase. ``PRDATA`` and ``PSLVERR`` are zero outside the access phase. An
address that is not a multiple of 4 is unmapped.

==========  ========  ======  =========================================================
Address     Name      Access  Fields
==========  ========  ======  =========================================================
0x000       ID        RO      0x4846_0001
0x004       CONFIG    RO      [3:0] decode width, [11:4] fetch bytes, [15:12] icache ways,
                              [23:16] icache KiB, [24] micro-op cache (0 loop buffer)
0x008       CTRL      RW      [0] micro-op cache enable, [1] way prediction enable,
                              [2] prefetch enable, [3] predictor flush on
                              ``context_switch``; bits 31:4 read as zero and ignore
                              writes; reset 0x7
0x00C       CMD       WO      [0] predictor flush, [1] clear counters
0x010       STATUS    RO      [0] predictor initialization or flush in progress,
                              [1] fence in progress
0x014       SIZES     RO      [3:0] tagged tables, [7:4] log2 of the entries of a tagged
                              table, [11:8] ITTAGE tables, [23:12] micro-ops of the
                              micro-op store
0x100+8n    CNTn_LO   RO      Counter n bits 31:0
0x104+8n    CNTn_HI   RO      Counter n bits 63:32
==========  ========  ======  =========================================================

Counters are 64 bits, cleared by reset and by CMD[1], and wrap. Reading the
low half does not latch the high half. An event is counted in the cycle after
the cycle it describes, so a read during traffic can miss the events of the
cycle before its access phase. Events in the cycle of a CMD[1] write are
cleared with the counters.

===  =============================================================================
n    Counted event
===  =============================================================================
0    Committed blocks (a commit is an event of the cycle after the port presents it,
     or of the cycle after that when a redirect names the same block in that cycle)
1    Conditional branches in the history bits of committed blocks
2    Mispredict redirects of conditional branches
3    Mispredict redirects of returns
4    Mispredict redirects of other indirect jumps
5    Blocks at F2 that missed in the BTB
6    F2 overrides
7    Early redirects from predecode
8    Fetch blocks started at IF0
9    Icache accesses
10   Icache misses (one per miss-buffer allocation by a demand access)
11   Icache data-way reads (one or four per access, one per reread of a way)
12   ITLB misses
13   Way-mispredict replays
14   Blocks delivered from the micro-op cache
15   Micro-op cache misses: blocks delivered through the icache while CTRL[0] is set
16   Micro-op cache fills (blocks installed)
17   Micro-op cache invalidations (one per ``fence.i`` or ``sfence.vma``)
18   Micro-ops written into the micro-op queue from the micro-op cache
19   Micro-ops written into the micro-op queue by the decoders
20   Prefetches issued (a prefetch that starts a burst)
21   Prefetches used: a demand access that hits a prefetched line not used before,
     or that waits on a prefetch burst
22   Prefetched lines replaced or invalidated before any demand access used them
23   Cycles in which the oldest block in fetch waits for a refill
===  =============================================================================

Counters 24 to 31 are unmapped in build P.

Every prefetch counted by counter 20 whose line is installed is later counted
exactly once by counter 21 or counter 22, or is still in the icache unused.
A prefetch whose burst was merged into by a demand access is counted by 21
and not again. Lines invalidated by ``fence.i`` are added to counter 22 one
per cycle after the invalidation, so the count is complete 1,024 cycles
after a ``fence.i`` at the latest. Counter 23 counts a cycle whenever the
oldest block that fetch holds has missed in the icache and waits for its
refill, whether or not prefetch is enabled.

While a block delivered from the micro-op cache (the loop buffer in E) waits
to be written into the micro-op queue, the block right behind it, and a
block behind a hit held right behind it, make no icache access. The block
right behind it makes its one access in the cycle the waiting block is
written or fails. The block behind the held hit makes its access one cycle
after the waiting block is written, or at most two cycles after it fails.
When the hit then waits in the stage, the first rule applies to that block.
No other block is read more than once while the wait lasts, so a rename hold
leaves counters 9 and 11 unchanged once every block that fetch holds has
been read.

Reset
-----

``rst_n`` is synchronous. While it is low no port accepts or starts a
transfer: ``m_uop_valid``, ``m_axi_arvalid``, ``m_ptw_req_valid``,
``s_fence_ready`` and ``s_apb_pready`` are low, and backend inputs are
ignored. The AXI slave, the walker and the backend share this reset, so no
response to a request made before reset arrives after it. One cycle of
``rst_n`` low is enough. Control state and valid bits are reset. Predictor arrays are then written to their initial
state by a sweep of 1,024 cycles, during which STATUS[0] reads 1.

In the first cycle after reset the block accepts an APB access and a
restart redirect. Fetch starts when the sweep ends, at the target of the
last restart if one was given and at ``reset_pc`` otherwise.

Predictor flush
---------------

A predictor flush is requested by CMD[0] or, when CTRL[3] is set, by a
``context_switch`` pulse. The request is taken by the first flush redirect in
the cycle of the CMD[0] access phase or the ``context_switch`` pulse, or
later. The front end then holds prediction, takes the commit of the block
named by that redirect if the redirect kept it, drops entries that are
committed but not trained, clears the micro-BTB, the BTB valid bits, the
return stack and both copies of the history, sweeps every predictor array to
its initial state in 1,024 cycles, and starts fetch at the saved redirect
target. STATUS[0] is set from the request until the cycle after fetch
restarts.

Outcomes where requests meet
----------------------------

=============================================  ===============================================
Case                                           Outcome
=============================================  ===============================================
Redirect and commit name one block in a cycle  The commit sees the rewritten block
Older mispredict after a younger one           Repair from the older block; the younger is gone
Backend, early and override redirects          Backend first, then predecode, then F2; the
in one cycle                                   others are dropped
F2 result and a redirect rewriting the         The redirect's end, direction and target win;
same block in one cycle                        F2's metadata is kept
Fence with misses outstanding                  Bursts complete on AXI; their lines are not
                                               installed; later misses to the line allocate a
                                               new buffer
Fence with walks outstanding                   Responses of stale walks are dropped
``satp`` change with walks outstanding         Their responses are dropped; the pages are
                                               walked again under the new ``satp``
Two misses to one line at one virtual index    The second merges into the first buffer; at
                                               two indexes (a synonym of the VIPT cache)
                                               each takes its own buffer and burst
Demand miss to a line being prefetched         It waits for the prefetch burst; no second
                                               burst, and counter 21 counts it
Prefetch and demand fetch of the icache tags   The demand fetch goes first; the prefetch
in one cycle                                   waits for a cycle without one
Prediction read and update of one row          Both are served; the read does not see the
                                               update, and every read of a later cycle does
Decay in the cycle of another update           See the TAGE rules below
APB access during the sweep                    Served normally
Redirect during the sweep                      The backend sends no redirect other than a
                                               restart; the last restart is recorded and
                                               fetch starts when the sweep ends
Predictor flush request and a flush redirect   The redirect takes the request
in one cycle
Predictor flush request while an earlier one   It joins the earlier one, except in the last
waits for its flush redirect or sweeps         cycle of the sweep, where it waits for the
                                               next flush redirect
=============================================  ===============================================

Build E
-------

Build E has the ports, registers and rules of build P, with a 16-byte window
of eight parcels, four rename lanes and a loop buffer in place of the
micro-op cache. Parcel offsets run from 0 to 7, the fall-through of a block
that starts at ``a`` is ``{a[47:4], 4'b0} + 2 * (end + 1)``, and a
mispredict of a straddling transfer names its block at parcel 7. Every
other port has the width given for build P.

=================  ======  =========  =========
Port               Dir     P          E
=================  ======  =========  =========
m_uop_valid        out     8          4
m_uop_data         out     8 x 137    4 x 137
s_redirect_offset  in      4          3
=================  ======  =========  =========

The read-only registers identify the build:

========  ============  ============
Register  P             E
========  ============  ============
CONFIG    0x0140_4208   0x0020_4104
SIZES     0x0060_05A8   0x0003_0094
========  ============  ============

In build E, CTRL[0] enables the loop buffer, and the counters below replace
or add to those of build P. Counters 28 to 31 are unmapped. The loop
buffer's capture, supply and discard rules are those of the Build E
document, section Loop buffer.

===  =============================================================================
n    Counted event in build E
===  =============================================================================
14   Loop-buffer blocks written into the micro-op queue, up to two a cycle
15   Blocks delivered through the icache while CTRL[0] is set
16   Loop-buffer captures completed
17   Captured loop-buffer bodies discarded
18   Micro-ops written into the micro-op queue from the loop buffer
24   Ends of loop-buffer supply by a mismatch
25   Ends of loop-buffer supply by a redirect
26   Ends of loop-buffer supply by a predictor flush
27   Ends of loop-buffer supply by a discard
===  =============================================================================

A predictor flush request ends loop-buffer supply in the cycle after the
CMD[0] write or the ``context_switch`` pulse that raises it. The flush
redirect that the request waits for ends supply as any redirect does. The
loop buffer reports each of its events one cycle after the cycle it
describes, so counters 16, 17 and 24 to 27 count them one cycle later than
the other counters count theirs.

Block prediction
----------------

The prediction pipeline has three stages. F0 looks up the micro-BTB and
chooses the next fetch address in the same cycle. F1 reads the BTB, the
bimodal table, the tagged tables and ITTAGE. F2 compares tags, forms the
final prediction, writes it into the block's FTQ entry, and overrides F0 when
its result differs. After a backend or predecode redirect the first block is
started by the micro-BTB in the following cycle and its main-predictor reads
start one cycle later, when the repaired history is ready.

Final prediction at F2
~~~~~~~~~~~~~~~~~~~~~~

Let ``s`` be the block's start parcel. The BTB entry of the block's start
address, if it hits, lists up to two control transfers (slot 0 and slot 1,
in parcel order), each with its parcel, kind, compressed flag, target and
target icache way, and whether the block is cut after slot 1.

#. Consider each valid slot whose parcel is at or after ``s``, in order.
#. A ``BR`` slot is taken when the tagged tables were read for this block and
   TAGE-SC-L predicts taken. It is not taken when the tables were not read.
   Every other kind is taken.
#. The first taken slot is the exit. The block ends at the exit's last
   parcel; its target is the slot target for ``BR``, ``JAL`` and ``CALL``,
   the top of the return stack for ``RET``, and the ITTAGE prediction for
   ``JALR`` and ``ICALL`` when ITTAGE provides one, else the slot target.
#. With no exit the block is not taken. It ends at the last parcel of slot 1
   when the entry is cut and slot 1 is considered, and at parcel 15
   otherwise, and continues at its fall-through.
#. The block's history bits are the directions of the ``BR`` slots that were
   considered and lie at or before the end, in parcel order (zero, one or
   two bits).

A control transfer whose second parcel lies in the next window is predicted
by the block that starts at parcel 0 of that window, as described under
straddling transfers below.

F2 overrides F0 when the end, the direction, the target (the fall-through
for a not-taken block), the history bits or the return-stack operation of
the exit (push for a taken ``CALL`` or ``ICALL``, pop for a taken ``RET``)
differ. An override keeps the F2
block, discards the blocks in F0 and F1 and every younger block in fetch and
decode, and restarts F0 at the F2 target in the next cycle with the history
of the F2 block plus its final bits.

Early redirect
~~~~~~~~~~~~~~

Predecode checks every block fetched through the icache against its
prediction and redirects from IF3 when:

* a ``JAL`` or ``CALL`` starts before the predicted exit (ends at or before
  the predicted end when the block is not taken): the block ends at it, taken
  to its target;
* the predicted exit is taken, but no instruction ends at the predicted end
  or the one that does is not a control transfer: the block runs to parcel 15
  not taken, unless the first rule applies;
* the block is not taken with a predicted end before parcel 15, and no
  instruction ends at that end: the block runs to parcel 15 not taken,
  unless the first rule applies, which then uses parcel 15 as the end;
* the predicted exit is a direct control transfer whose target differs from
  the decoded one: the block keeps its end with the decoded target;
* the predicted exit is taken and the control transfer that ends at the
  predicted end has another return-stack operation than the predicted exit
  kind, where ``CALL`` and ``ICALL`` push, ``RET`` pops and the other kinds
  do neither: the block keeps its end, takes the decoded kind and takes the
  decoded target for a direct transfer or keeps the predicted one for an
  indirect transfer.

Every early redirect of block ``B`` rewrites the end, direction, target and
exit kind of ``B`` in the FTQ, discards every younger block and restarts
prediction at the new target. In the cycle after the redirect the return
stack is restored to the stack ``B`` saw at F2 and ``B``'s corrected push or
pop is applied, so the blocks after ``B`` are predicted again from the right
stack. A jump patched into a call of the same offset is therefore corrected
at its first run. Training then writes the decoded kind into ``B``'s BTB
slot, and a micro-BTB entry that still holds the old kind is rewritten when
F2 overrides it at the next prediction of ``B`` after that training.

The BTB entry that named a branch where there is none, or cut a block
inside an instruction, is rewritten or cleared at training from the
predecoded transfers. Blocks delivered from the micro-op cache carry the
branch positions and kinds stored with the line, which are written to the
FTQ on delivery and checked by the same rules.

A not-taken block that ends at an instruction before parcel 15 never waits
for the second half of a 32-bit instruction at parcel 15, because that
instruction belongs to the next block.

Straddling transfers
~~~~~~~~~~~~~~~~~~~~

A straddling transfer is a 32-bit control transfer that starts at parcel 15
of window ``W``. The instruction belongs to the block that holds parcel 15
of ``W`` (block ``A``), which runs to parcel 15 not taken. The transfer is
predicted, checked and trained by the next block ``B``, which starts at
parcel 0 of ``W + 1``. For ``B`` the transfer counts as a one-parcel control
transfer at parcel 0 with the compressed flag set and with the kind and
direct target of the whole instruction. ``B`` therefore predicts it from its
BTB slot like any other transfer. When it is taken, ``B`` ends at parcel 0,
its return address is ``B + 2`` and its path-history bit is that of parcel 0.
``B`` shifts in the transfer's history bit, and predecode reports the
transfer as ``B``'s first control transfer.

The micro-op of the instruction carries ``A``'s pointer and its ``pc`` is
``W + 30``. Its ``pred_taken`` is set when ``B``'s final prediction, after
any early redirect of ``B``, ends at parcel 0 taken. ``B`` then delivers no
micro-op. The early-redirect rules apply to ``B`` with the transfer as its
instruction at parcel 0, on both delivery paths.

When the fetch of ``B`` faults, the instruction becomes a fault micro-op as
described under errors. When ``B``'s start address is not a valid fetch
address, ``B`` then delivers no micro-op of its own.

Micro-BTB
~~~~~~~~~

64 entries, fully associative, tagged by start address bits 24:1. An entry
holds the block's end, direction, target, exit kind, history bits, target
icache way, and three flags: the block contains a conditional branch, the
block contains an indirect jump (a considered ``JALR`` or ``ICALL`` slot,
including one after a ``BR`` exit), the block's exit is a ``RET``. The target of
a not-taken entry is the block's fall-through, and that of a ``RET`` exit is
the F2 target (the return-stack top, or the BTB slot target when the stack
held no live entry). A hit predicts the entry, and the next block starts at
its target whether or not it is taken, except that an entry whose exit is a
``RET`` starts the next block at the return-stack top as it stands after the
calls and returns that F0 predicted for the blocks issued in the two cycles
before. Such a block sends no target icache way unless it takes the entry's
target. That top is the return address of the younger of those blocks that
is a call, when no return follows it, or the stack top seen at F2 in the
same cycle when the two blocks neither call nor return, or a call is
followed by a return, the stack holds a live entry, and no backend or
predecode redirect arrived within the two cycles before the lookup. In every
other case the entry's target is used.
A miss predicts a not-taken block ending at parcel 15 with no history bits,
followed by the next window.

At F2 the entry for the block's start address is written with the F2
prediction when F2 overrides, or when the flags differ from what F2 found. A missing entry is allocated
only for a block that has a ``BR`` slot or a taken exit. The victim is the
lowest-numbered invalid entry, else the entry named by a round-robin pointer
that advances on each allocation. A block that hits an entry without the
conditional-branch flag reads no bimodal, tagged or corrector table; one
without the indirect flag reads no ITTAGE table. After a miss every table is
read.

At the ports of ``hf_ubtb`` the rules read as follows.

==============================  ==================================================
Port event                      Rule
==============================  ==================================================
Lookup (``lk_valid``)           Answered in the same cycle from the entries as
                                they stood at the start of the cycle. Without a
                                lookup every ``lk_*`` output is zero
Write (``wr_valid``)            Rewrites the valid entry whose tag equals the
                                tag of ``wr_pc``, else allocates the victim. It
                                is seen by lookups from the next cycle
Victim                          The lowest-numbered invalid entry, else the entry
                                named by a 6-bit round-robin pointer, which
                                advances by one on each allocation
Way training (``wt_valid``)     Sets the target way of the valid entry whose tag
                                equals the tag of ``wt_pc``. A write to the same
                                entry in the same cycle wins
``clear`` or reset              Invalidates every entry and sets the pointer to 0
==============================  ==================================================

BTB
~~~

An entry describes the block that starts at one address, its start parcel
included. The BTB has 1,024 sets of 4 ways. For a block starting at ``a``
the set is ``a[14:5] ^ {a[4:1], 6'b0}``, and an entry hits when it is valid,
its 12-bit tag equals ``a[26:15] ^ a[38:27]`` and its start parcel equals
``a[4:1]``. At most one way hits. The BTB is read for every block.

================  ====================================================================
Field             Content
================  ====================================================================
tag, start        12-bit tag and 4-bit start parcel of the block
slot 0, slot 1    Valid, parcel of the first parcel, kind, compressed flag, target,
                  target icache way with its valid bit
ft way            Icache way of the fall-through block, with its valid bit
cut               The block ends after slot 1 when slot 1 is not taken
================  ====================================================================

The transfers of a block are the control transfers that start at or after
its start parcel ``s`` and end inside the window, where a straddling
transfer counts at parcel 0 of the block that starts there. Predecode, or
the micro-op cache on a hit, reports for each block the first two of them.

At training, for block ``B`` starting at ``a`` with final end ``e``, the
entry of ``a`` is formed as follows.

#. The slots are the reported transfers with parcels at or before ``e``,
   followed by the slots of the entry read at prediction with parcels after
   ``e``, keeping the first two in parcel order. A reported slot takes its
   predecoded target, and an indirect one the block's final target when it
   is the taken exit.
#. A reported slot keeps the target way of the slot with the same parcel and
   kind in the entry read at prediction. The taken exit's slot takes the hit
   way of the next block when it is known.
#. The entry is cut when slot 1 ends before parcel 15 and ``B`` is taken
   with ``e`` after the end of slot 1. It is not cut when ``B`` is not taken
   with ``e`` at parcel 15. Otherwise it is cut when the entry read at
   prediction hit and was cut with a slot 1 of the same parcel and
   compressed flag. A window whose later transfers are never taken is
   therefore never cut.
#. The ft way is the hit way of the next block when ``B`` is not taken and
   that way is known, and otherwise the ft way of the entry read at
   prediction.

Every input of these rules lies between ``s`` and ``e``, so an entry does
not depend on which path delivered the block. A block with no reported
transfer at or before ``e`` writes nothing, except that a not-taken block
that hit an entry with a slot at or before ``e`` clears the valid bit of that
entry. A block whose new entry equals the entry read at prediction writes
nothing. Otherwise, on a hit at prediction, the entry is rewritten in its
way. On a miss the way is the lowest way that was
invalid at prediction, else the way named by a round-robin pointer. The
pointer advances on every write after a miss, whichever way it takes, and
restarts at 0 with every sweep. The
exit of a block predicted from a missing or uncut entry can lie after slot 1.
That exit sets the cut, and is then learnt by the block that starts after
the cut.

At the ports of ``hf_btb`` the rules read as follows.

==============================  ==================================================
Port event                      Rule
==============================  ==================================================
Read (``req_valid``)            Made in cycle ``t``, answered on the ``resp_*``
                                ports in cycle ``t + 2``, which hold their value
                                until the next answer. The read sees every update
                                accepted before cycle ``t``
Update (``upd_valid``)          Accepted in every cycle in which it is high,
                                which is never during the sweep. A valid bit is
                                set or cleared at acceptance, and the entry is
                                written in the next cycle
Sweep                           ``sweep_valid`` clears the valid bits of set
                                ``sweep_idx``; the sweep covers every set
==============================  ==================================================

Global history
~~~~~~~~~~~~~~

The history is a sequence of direction bits, newest first (``h[0]``), one per
history bit of each block in program order. The path history is 16 bits, a
shift register that takes ``addr[1] ^ addr[5]`` of the last parcel of each
block that ends in a taken exit, newest in bit 0.

For a table with history length ``L`` and a fold of width ``W``, the folded
history is

``fold(L, W) = XOR over k in [0, L) of h[k] << (k mod W)``

Folds are kept up to date by rotating left by one, inserting the new bit at
bit 0, and removing ``h[L]`` at bit ``L mod W`` for every bit shifted in. The
speculative history includes every predicted block up to the block being
predicted. A mispredict or replay of block ``B`` restores the history before
``B`` and shifts in ``B``'s corrected bits: the ``BR`` slots considered at
prediction with parcels before the named instruction as not taken, followed
by the named instruction's direction if it is a conditional branch, keeping
the last two. A flush restores the committed history (the bits of every
committed block) and shifts in the same corrected bits of ``B``. A replay or
flush that names the first instruction of ``B`` discards ``B``, whose
corrected bits are then empty, so nothing is shifted in. A restart clears both
copies and shifts in nothing. ``hf_ghist`` receives a restart as a clear
(``rec_src`` 2) and ignores ``rec_cnt``, ``rec_bits``, ``rec_taken`` and
``rec_pathbit`` with it.

The committed bits of a block always equal the bits of its last speculative
prediction or repair, because both come from its FTQ entry. Every bit of the
speculative history is thus a bit of a committed block or of a block still in
the FTQ, and a restore from a checkpoint or from the commit copy gives folds
equal to the folds of the restored history. When a flush and the commit of
the flushed block arrive in one cycle, the flush restores the committed
history as it stood before that commit.

TAGE
~~~~

Eight tagged tables ``T1`` to ``T8`` with history lengths 4, 8, 17, 35, 72,
150, 310 and 640 and tag widths 8, 9, 9, 10, 11, 11, 12 and 13. Each table
has 512 rows of two entries, one per BTB slot. An entry holds a tag, a 3-bit
direction counter ``ctr`` (taken when ``ctr >= 4``) and a 2-bit usefulness
counter ``u``. The bimodal table has 4,096 rows of two 2-bit counters (taken
when the counter is 2 or 3).

The tables are indexed by the block address ``a``: the block's start
address with bits 16:13 XORed with its start parcel (``a[16:13] =
start[16:13] ^ start[4:1]``), so that the blocks of one window use separate
rows. ``req_pc`` of ``hf_tage`` and ``hf_ittage`` carries this address, and
the statistical corrector and ITTAGE use it too. The loop predictor uses the
start address itself. With
``b = a[47:5]``:

* bimodal row: ``b[11:0]``
* row of ``Ti``: ``b[8:0] ^ b[17:9] ^ fold(Li, 9) ^ p9(i)``, where ``p``
  is the path history with bits at and above ``min(Li, 16)`` cleared and
  ``p9 = p[8:0] ^ {2'b0, p[15:9]}``
* tag of ``Ti``: ``(b[Wi-1:0] ^ fold(Li, Wi) ^ (fold(Li, Wi-1) << 1))``
  truncated to ``Wi`` bits

For each slot, the provider is the highest-numbered table whose entry tag
equals the computed tag, and the alternate is the next lower matching table,
else the bimodal counter. The provider's prediction is its counter, or the
bimodal counter when no table matches. A provider whose ``ctr`` is 3 or 4
and whose ``u`` is 0 is new. For a new provider the TAGE direction is the
alternate's prediction when the 4-bit counter ``use_alt`` is 8 or more, as
read in the cycle of the table read. Otherwise the TAGE direction is the
provider's prediction.

A training update is made for each ``BR`` slot that was considered at
prediction, lies at or before the block's final end, and whose tables were
read. Its outcome is taken only for the slot of the block's taken exit, when
that exit is a ``BR``. That slot is the one whose parcel is the first parcel
of the reported transfer that ends at the block's final end, so a compressed
branch that ends one parcel before a compressed exit is trained not taken. An
exit that is not among the two reported transfers trains no slot taken,
because a slot of an entry formed from the same code cannot lie there. The
provider, the alternate and their predictions are those of the prediction.
The old value of a row is the row as written by the most recent of the last
eight row writes of that table, when one of them wrote the row, and otherwise
the row read at prediction. Each tagged table and the bimodal table keep
their own last eight writes, counting every row write of an update (counter
steps, allocations and usefulness steps). From these old values:

#. With a provider, its ``ctr`` steps toward the outcome (saturating). If the
   alternate's prediction differs from the provider's, the provider's ``u``
   steps up when the provider was right and down otherwise (saturating).
   Without a provider the bimodal counter steps toward the outcome.
#. For a new provider whose prediction differs from the alternate's,
   ``use_alt`` steps up when the alternate's prediction equals the outcome
   and down otherwise, saturating at 0 and 15.
#. When the TAGE direction was wrong and the provider is not ``T8``, the
   tables above the provider (all tables without a provider) are the
   candidates.
   The lowest candidate whose ``u`` is zero is allocated: its tag is set,
   ``ctr`` is 4 for taken and 3 for not taken, and ``u`` is 0. The
   allocation-failure counter (8 bits) then steps down, saturating at 0.
#. When every candidate's ``u`` is non-zero, every candidate's ``u`` steps
   down and the failure counter steps up. When it reaches 255, every ``u``
   of every table loses one bit plane, the high bit at the first decay and
   the low and high bits alternately after that, and the counter returns
   to 0.

When both slots of a block train, slot 0 is applied before slot 1, and each
steps the failure counter in that order. A decay is applied after every row
write of the update that triggered it, so those rows lose the plane as well.
The plane order restarts with the high plane after every sweep.

A row is written whole, so the entry of the other slot is written back with
its old value. An update accepted in cycle ``t`` is applied
in full, including any decay it triggers, before every prediction read of
cycle ``t + 1``; a prediction read in cycle ``t`` does not see it. One
update is accepted per cycle. A decay clears the plane in the entries as they stand when it is
applied, including rows accepted but not yet written to the arrays; a row
written by a later update holds exactly what that update computed.

A decay also clears the plane in the remembered writes. After reset and
after a predictor flush every tagged entry holds tag 0, ``ctr`` 3 and ``u``
0, every bimodal counter is 1, the failure counter is 0, ``use_alt`` is 8 and
no write is remembered.

Statistical corrector
~~~~~~~~~~~~~~~~~~~~~

The statistical corrector (SC) can reverse the TAGE direction of a ``BR``
slot. It has four tables ``S0`` to ``S3`` of 128 rows. A row holds four 6-bit
two's complement counters (-32 to 31), one for each TAGE outcome ``o`` and
slot ``k``, at row bits ``[12*o + 6*k +: 6]``, so a table has 256 entries of
two slots. ``S0`` is the bias table. ``S1``, ``S2`` and ``S3`` use the
histories of ``T1``, ``T2`` and ``T3`` (4, 8 and 17 branches) through their
9-bit index folds ``F1``, ``F2`` and ``F3``. With ``b = a[47:5]``:

* row of ``S0``: ``b[6:0] ^ b[13:7]``
* row of ``Sj`` (j = 1 to 3): ``b[6:0] ^ b[13:7] ^ Fj[6:0] ^ {5'b0, Fj[8:7]}``

The SC tables are read whenever the TAGE tables are read, in the same cycle.
For each slot ``k`` and each outcome ``o`` the sum is

``S(k, o) = sum over j of (2 * c_j(o, k) + 1)``

a value from -252 to 252. The SC direction is ``S >= 0``. The threshold
``theta`` is an 8-bit unsigned register and ``TC`` a 6-bit two's complement
register. ``theta`` is read in the cycle of the table read. For TAGE direction
``o`` of slot ``k``, SC reverses the direction when the SC direction differs
from ``o`` and ``|S(k, o)| >= theta``. The result is the TAGE-SC direction.

A training update of a ``BR`` slot (the same slots as TAGE) with outcome
``y`` uses the TAGE direction ``o`` read at prediction and the counters
``c_j(o, k)`` read at prediction, from which ``S`` and the SC direction
``d`` are formed again. The counters it steps and writes back start from the
old value of each row. As for TAGE, this is the row as written by the most
recent of the last eight row writes of that SC table, when one of them wrote
the row, and otherwise the row read at prediction. Each SC table keeps its
own last eight writes.

#. When ``d != y`` or ``|S| < theta``, each ``c_j(o, k)`` of the old row
   steps toward ``y`` (up for taken), saturating at -32 and 31.
#. When ``d != o``, ``TC`` steps up if ``d != y`` and down otherwise. A step
   up from 31 sets ``TC`` to 0 and steps ``theta`` up, saturating at 255. A
   step down from -32 sets ``TC`` to 0 and steps ``theta`` down, saturating at
   0.

Step 1 uses ``theta`` as it stood before the update, for both slots. The
steps of ``TC`` and ``theta`` are applied for slot 0 before slot 1. When step
1 applies to at least one trained slot, every SC table writes its row whole:
the stepped counters, and every other counter with its old value. Otherwise
no SC row is written and no write is remembered. The visibility of an update
is that of TAGE: it is seen by every read issued in the cycle after it was
accepted. After reset and after a predictor flush every counter is 0,
``theta`` is 32, ``TC`` is 0 and no write is remembered.

Loop predictor
~~~~~~~~~~~~~~

The loop predictor has 32 fully associative entries, one per branch. An
entry holds a valid bit, a 16-bit tag, the loop direction ``dir``, a 10-bit
trip count ``trip``, a 10-bit speculative iteration count ``spec``, a 10-bit
committed iteration count ``iter``, a 2-bit confidence ``conf``, a 3-bit
age, a clean bit, and the FTQ pointer of the latest block that stepped it
(``last``, with a valid bit).

Entries are keyed by the address of the branch, so a branch has the same
entry in every block that contains it, whatever its slot. For a block that
starts at ``start``, the branch of slot ``k`` with parcel offset ``o`` in the
window lies at ``p = {start[47:5], o, 1'b0}``, and the tag of slot ``k`` is
``p[16:1] ^ p[32:17]``. Slot ``k`` hits entry ``e`` when ``e`` is valid and
holds the tag of slot ``k``. At most one entry hits a slot. Slots with
different offsets have tags that differ in bits 3:0, so the two branches of
a block never hit the same entry.

The loop predictor is looked up at F2 for every block whose TAGE tables were
read, from its state before that cycle. For a hit, the loop direction is
``!dir`` when ``spec == trip`` and ``dir`` otherwise. The loop predictor is
used when ``conf`` is 3 and the entry is clean, and its direction then
replaces the TAGE-SC direction. The result is the TAGE-SC-L direction of the slot.

Speculative step
   When the F2 block is kept, every slot ``k`` among the block's history
   bits (the ``BR`` slots considered up to the exit) that hits an entry
   ``e`` steps it. The checkpoint of the block's FTQ entry records
   ``{valid, e, spec, pos}`` for each slot, where ``pos`` is the slot's
   position among the history bits (0 or 1) and ``spec`` is that of ``e``
   as it stands after the training update and repair of the cycle. A slot
   that is not among the history bits or does not hit records invalid.
   Every entry whose valid ``last`` has the index of the block's FTQ entry
   loses its ``last``. Then ``spec`` of each stepped entry becomes
   ``spec + 1`` (saturating at 1023) when the TAGE-SC-L direction of its
   slot equals ``dir``, and 0 otherwise, and its ``last`` becomes the
   block's pointer. A step to 0 makes the entry clean.

Repair
   A mispredict, replay, flush or early redirect of block ``B`` first makes
   every entry whose valid ``last`` is younger than ``B`` unclean, because a
   discarded block stepped it. Then, for each valid slot record of ``B``'s
   checkpoint, it sets ``spec`` of entry ``e`` to the recorded value and,
   when ``pos`` is less than the number of corrected history bits of the
   block, steps it with corrected bit ``pos`` as above. Each entry so
   restored becomes clean with ``last`` set to ``B``. An override needs no
   repair, because the step used the F2 direction. A restart sets ``spec``
   to ``iter`` and makes every entry unclean.

A training update uses the TAGE-SC direction ``f`` and the loop lookup of
each trained slot recorded at prediction (tag, hit, entry, loop direction
``l``, used). Slot 0 is trained before slot 1. A recorded hit counts only if
the entry is still valid with the slot's tag.

#. A hit that was used with ``l != y`` frees the entry. Nothing else is done
   for the slot.
#. A hit that was used with ``l == y`` while ``f != y`` steps the age up,
   saturating at 7.
#. For a hit, an outcome equal to ``dir`` steps ``iter`` up; reaching 1023
   frees the entry. An outcome differing from ``dir`` ends the loop: when
   ``iter == trip`` the confidence steps up, saturating at 3, otherwise
   ``trip`` takes ``iter`` and ``conf`` becomes 0. ``iter`` then becomes 0.
#. Without a hit, when ``f != y`` and no allocation was tried earlier in the
   same update, an allocation is tried. It does nothing when a valid entry
   already holds the slot's tag (a younger instance allocated it).
   Otherwise the entry at the 5-bit replacement pointer is taken if it is
   invalid or its age is 0, with the slot's tag, ``dir = !y``, ``trip``,
   ``spec`` and ``iter`` 0, ``conf`` 0, age 7, clean and no ``last``, and
   its age steps down if not. The pointer then advances by one.

In a cycle the training update is applied first, then a repair, then the
speculative step. A step of an entry that the update of the same cycle
allocated or freed is dropped, while the checkpoint is still written. After
reset and after a predictor flush every entry and checkpoint is invalid and
the pointer is 0.

ITTAGE
~~~~~~

ITTAGE predicts the target of a block whose exit is a ``JALR`` or ``ICALL``.
Its five tagged tables ``I1`` to ``I5`` use history lengths 8, 16, 32, 64
and 128 and have 256 entries of one slot. An entry holds a valid bit, a 9-bit
tag, a 2-bit confidence ``conf``, a 1-bit usefulness ``u`` and a target
(``a[47:1]``). The base prediction is the BTB target of the first considered
slot of kind ``JALR`` or ``ICALL``.

For table ``Ii`` the history folds are ``G8 = fold(Li, 8)`` and
``G9 = fold(Li, 9)``:

* index: ``b[7:0] ^ b[15:8] ^ G8``
* tag: ``(b[8:0] ^ G9 ^ (G8 << 1))`` truncated to 9 bits

The provider is the highest table whose entry is valid with an equal tag, and
the alternate is the next lower such table, else the base. The prediction is
the provider's target, or the base target without a provider. ITTAGE is read
for every block whose micro-BTB entry does not mark it free of indirect jumps.
The metadata records the indices, tags, provider, the provider's ``conf``,
the ``u`` of every table's entry, the predicted target and whether the
alternate's target equals the provider's.

A training update is made for a block whose final exit is a taken ``JALR``
or ``ICALL`` and whose ITTAGE tables were read. With ``t`` the final target:

#. With a provider, when the alternate's target differs from the provider's,
   ``u`` of the provider becomes 1 if the prediction equals ``t`` and 0
   otherwise.
#. With a provider that predicted ``t``, ``conf`` steps up (saturating at 3).
   With one that did not, ``conf`` steps down when non-zero, and when it is 0
   the target is replaced by ``t``. The entry keeps its tag and is valid.
#. When the prediction differs from ``t`` and the provider is not ``I5``,
   the tables above the provider (all tables without a provider) are the
   candidates. The lowest candidate whose recorded ``u`` is 0 is allocated
   with the tag, ``conf`` 0, ``u`` 0 and target ``t``, and an 8-bit
   allocation-failure counter steps down, saturating at 0. When every
   candidate's ``u`` is 1, every candidate's ``u`` becomes 0 and the counter
   steps up. When it reaches 255 every ``u`` of every table becomes 0, after
   the writes of the update, and the counter returns to 0.

Entries are written whole from the values read at prediction, with the same
write timing and visibility as the TAGE tables. After reset and after
a predictor flush every entry is invalid with ``u`` 0 and the failure counter
is 0.

Predictor unit ports
~~~~~~~~~~~~~~~~~~~~

The testbench monitors the predictor units at their own ports. A read
request of ``hf_tage``, ``hf_tage_sc`` or ``hf_ittage`` in cycle ``t``
returns its result in cycle ``t + 2`` (F2) and sees every update accepted
before cycle ``t``. The loop predictor answers a lookup in the same cycle. An update is accepted in every
cycle in which ``upd_valid`` is high. No request or update is made during
the sweep, and no unit ever holds a request. The metadata a result returns comes
back unchanged with the update of that block. Besides the ports listed, every
unit has ``clk``, ``rst_n`` and ``sweep_valid``, and those with arrays have
``sweep_idx``.

``hf_tage`` keeps its TAGE ports. ``resp_taken`` is the TAGE direction and
the following ports are added.

================  ===  =====  ====================================================
Port              Dir  Width  Description
================  ===  =====  ====================================================
resp_final        out  2      F2: TAGE-SC-L direction per slot
f2_keep           in   1      F2: the block is kept (speculative step and checkpoint)
f2_ptr            in   7      F2: FTQ pointer of the block
f2_hist_mask      in   2      F2: slots among the block's history bits
f2_slot_off       in   8      F2: parcel offset in the window of the BTB branch of
                              slot ``k``, at ``[4*k +: 4]``
rep_valid         in   1      Loop repair of a mispredict, replay, flush or early redirect
rep_clear         in   1      Repair is a restart
rep_ptr           in   7      Redirected block
rep_cnt           in   2      Corrected history bit count of the block
rep_bits          in   2      Corrected history bits, first in bit 0
================  ===  =====  ====================================================

``hf_tage_sc`` (inside ``hf_tage``):

================  ===  =====  ====================================================
Port              Dir  Width  Description
================  ===  =====  ====================================================
req_valid         in   1      Read, same cycle as the TAGE read
req_pc            in   48     Block address (see TAGE)
req_fold          in   27     ``F1``, ``F2``, ``F3``; ``Fj`` at ``[9*(j-1) +: 9]``
resp_sum          out  36     F2: ``S(k, o)`` at ``[9*(2*k+o) +: 9]``
resp_flip         out  4      F2: bit ``2*k+o`` set when SC reverses outcome ``o`` of slot ``k``
resp_meta         out  128    F2: metadata
upd_valid         in   1      Update accepted by ``hf_tage`` this cycle
upd_mask          in   2      Trained slots
upd_taken         in   2      Outcomes
upd_pred          in   2      TAGE directions recorded at prediction
upd_meta          in   128    Metadata of the block
================  ===  =====  ====================================================

``hf_tage_loop`` (inside ``hf_tage``):

================  ===  =====  ====================================================
Port              Dir  Width  Description
================  ===  =====  ====================================================
req_valid         in   1      F2 lookup of a block whose TAGE tables were read
req_pc            in   48     Block start address
req_slot_off      in   8      Parcel offset in the window of slot ``k``, at
                              ``[4*k +: 4]``
f1_valid          in   1      The block in F1, which is looked up in the next cycle
                              when ``req_valid`` is then high
f1_pc             in   48     Start address of the block in F1
resp_hit          out  2      Slot hits an entry
resp_used         out  2      Hit that is used (``conf`` 3 and clean)
resp_taken        out  2      Loop direction
spec_valid        in   1      Step and checkpoint of the F2 block; only with req_valid
spec_ptr          in   7      FTQ pointer of the block
spec_mask         in   2      Slots among the block's history bits
spec_taken        in   2      TAGE-SC-L direction per slot
rep_valid         in   1      Repair, as at ``hf_tage``
rep_clear         in   1      Repair is a restart
rep_ptr           in   7      Redirected block
rep_cnt           in   2      Corrected history bit count
rep_bits          in   2      Corrected history bits
resp_meta         out  48     F2: metadata
upd_valid         in   1      Update accepted by ``hf_tage`` this cycle
upd_mask          in   2      Trained slots
upd_taken         in   2      Outcomes
upd_final         in   2      TAGE-SC directions recorded at prediction
upd_meta          in   48     Metadata of the block
================  ===  =====  ====================================================

A slot that holds no branch may carry any offset and is looked up with it.
A lookup with ``req_valid`` in cycle ``t`` needs ``f1_valid`` and the same
address on ``f1_pc`` in cycle ``t - 1``.
The two slots of ``spec_mask`` have different offsets when both
are set, and so do the two slots of ``upd_mask`` at the prediction of that
block.

``hf_ittage`` leaves the base target to ``hf_bpu_pred``, which receives it
from the BTB in the same cycle. Its outputs come from flops, and
``hf_bpu_pred`` completes the result: without a provider the prediction is
the base target, the metadata's predicted target (bits 144:98) is the final
prediction, and its alternate flag (bit 92) compares the base target with
the provider's when no lower table hits. The monitor sees the completed
result.

``hf_ittage``:

================  ===  =====  ====================================================
Port              Dir  Width  Description
================  ===  =====  ====================================================
sweep_valid       in   1      Initialization sweep in progress
req_valid         in   1      Read request
req_pc            in   48     Block address (see TAGE)
req_folds         in   125    Table ``i`` at ``[25*i +: 25]`` as ``{G8, G9, G8}``
resp_hit          out  1      F2: a table provides
resp_alt_hit      out  1      F2: a lower table hits as well
resp_target       out  48     F2: the provider's target
resp_meta         out  160    F2: metadata, without the base target
upd_valid         in   1      Update, accepted in its cycle
upd_target        in   48     Final target of the block
upd_meta          in   160    Metadata of the block
================  ===  =====  ====================================================

Return stack
~~~~~~~~~~~~

The stack is a circular buffer of 32 entries with a top pointer and a count
of live entries. A push advances the pointer, writes the address after the
exit instruction and adds one to the count, up to 32. A pop reads the entry at
the pointer, steps the pointer back and removes one from the count, down to
zero. A block whose exit is a ``CALL`` or ``ICALL`` pushes and one whose exit
is a ``RET`` pops, in prediction order at F2 and again at commit. The stack
seen by a block at F2 is the committed stack with the pushes and pops of
every older uncommitted block applied in order. Thirty-three nested calls
therefore overwrite the oldest entry while the count stays at 32, and the
return that would have reached the overwritten entry finds the stack empty.

A ``RET`` exit is predicted to the entry at the pointer when the count is not
zero. When the count is zero, the return is predicted to the target stored in
its BTB slot. The count is zero after reset, a restart or a predictor flush,
and once the pops have outnumbered the pushes still held, where an entry lost
to overflow is no longer held. Training writes the slot of a taken ``RET``
exit with the block's final target, so the slot holds the last committed
target of that return. A redirect of block ``B`` restores the stack seen by
``B`` at F2, its count included, and applies ``B``'s corrected push or pop.

For example, after 40 nested calls the count is 32. The first 32 returns are
predicted from the stack, to the return addresses of calls 40 down to 9, and
the 33rd to 40th returns take their BTB targets. A pop with the count at zero
leaves it at zero, so a call after two such pops makes the count one and the
next return is predicted from the stack.

At the ports of ``hf_ras`` the same rules read as follows.

==============================  ==================================================
Port event                      Rule
==============================  ==================================================
``top_addr``, ``top_live``      The entry at the pointer and whether the count is
                                not zero, for the block whose op is presented in
                                the same cycle, with every op, repair and commit
                                of earlier cycles applied. ``top_addr`` has no
                                meaning while ``top_live`` is low
Repair of ``B`` (``rep_*``)     Restores the stack ``B`` saw at its op, count
                                included, and applies ``rep_push`` or
                                ``rep_pop``. A redirect that discards ``B``
                                itself is a repair of ``B`` with neither, and
                                the next op reuses ``B``'s pointer
Cycle after a repair            No op is presented. ``top_live`` already
                                follows the repair, and ``top_addr`` does from
                                the next cycle
Op and repair in one cycle      The repair is applied and the op is ignored,
                                because it belongs to a discarded block
``rep_clear`` or ``cm_clear``   Either empties both the speculative and the
                                committed stack and sets the count to zero
==============================  ==================================================

Fetch target queue
------------------

The FTQ holds 48 blocks between prediction and training. A block is
allocated at F0, delivered to fetch in allocation order, written by F2, by
predecode and by redirects, committed by the backend in order, and trained
one block per cycle. An entry is freed only when its training update has been
accepted. No block is lost, duplicated or reordered between allocation,
delivery to rename and training, except those a redirect discards.

Two entries are kept in reserve for the first two blocks after a backend
redirect. The FTQ is full when it holds 46 blocks, except for an allocation
into the pointer that the last backend redirect rewound the queue to or the
pointer after it, which finds the FTQ full only at 48 blocks, until the block
at the first of these pointers has been trained. A backend redirect rewinds
the queue in the cycle after it arrives, and the count in that cycle is
taken after the rewind. In the cycle of an early redirect or override the
count is taken before its rewind. A full FTQ holds F0.

Micro-ops of a block pass to rename only after F2 has written the block.
Micro-ops past the block's final end are dropped at that point, and a block
whose final end lies past what was fetched is fetched again.

Micro-op cache
--------------

The micro-op cache keeps the micro-ops of decoded blocks, so that a block
fetched again reaches rename without an icache read or decode. It holds 1,536
micro-ops in 32 sets of 6 ways. A way holds up to 8 micro-ops, and a block of
9 to 16 micro-ops takes two ways of its set. Blocks are looked up by their
start address. The set of a block is ``VA[9:5] ^ {2'b00, VA[4:2]}``, the set
of its window with the parcel pair of its start folded into the three low
bits, so the blocks of one window are spread over up to eight sets. Parcels
0 and 1 form one pair, so a block that starts at parcel 1 is looked up in
the set of a block filled at parcel 0.

A block is delivered from the micro-op cache only when every condition below
holds, and through the icache and the decoders otherwise:

* CTRL[0] is set.
* A block of the same window, privilege, translation mode and, under
  translation, ASID was filled, and no fence has been accepted since. Its
  start address is the block's start address, or parcel 0 of the window when
  the block starts at parcel 1 and the filled block's first instruction is at
  parcel 1.
* The filled block ends at or beyond the block's final end.
* The filled block passes the checks of the early redirect section against
  the final prediction: no ``JAL`` or ``CALL`` before the exit (at or before
  the end when the block is not taken), a taken exit ends at a control
  transfer with the predicted return-stack operation, a not-taken block that
  ends before parcel 15 ends at an instruction, and a direct exit has the
  predicted target. A block that fails is fetched through the icache, where
  predecode raises the early redirect and the BTB and micro-BTB are
  corrected as for any other block.
* The filled block starts where icache fetch would start: one parcel in when
  the previous block was delivered from the micro-op cache and ends with the
  first half of a 32-bit instruction, and at the start address otherwise.
* Predecode does not hold a previous block that waits for this block's first
  parcel.
* When the filled block ends with the first half of a straddling transfer and
  the block's final end is parcel 15, the next block's final prediction
  passes the checks of the early redirect section at parcel 0 with that
  transfer. The block waits for that prediction.

The micro-ops delivered on a hit are those whose first parcel lies at or
before the block's final end. They equal in every field the micro-ops the
decoders produce for the block, including ``pred_taken``. On delivery the
first two control transfers of the filled block are written into the FTQ
entry, as predecode does for a block fetched through the icache. A block
that follows one delivered with the first half of a straddling transfer
reports that transfer at parcel 0, on either path.

A block is filled when its last micro-op leaves the decoders if CTRL[0] is
set, none of its micro-ops is a fault micro-op, no fence was accepted while
it was decoded, and no redirect discarded it or named it while it was
decoded. A backend mispredict that names the block is the exception: it
rewrites the block's end and leaves its micro-ops as decoded, so the block
is still filled. A block is not filled again while the cache holds a fill of
it from the same first parcel that ends at or beyond its end, so a running
loop's blocks are filled once. Any other fill replaces every earlier fill of
the same block. Fills are a performance matter and may be skipped (at most
one block is filled per cycle).

A block after a straddling transfer that ends at parcel 0 holds no
micro-op. It is filled under the same conditions when it enters the
decoders, unless the fetch of its window faulted. The fill starts one
parcel in and ends at parcel 0, so the conditions above deliver it only
behind a block delivered from the micro-op cache with the first half of the
transfer. It then delivers no micro-op, and its exit is the straddling
transfer, which was checked with the block before it.

Blocks reach rename in FTQ order, whichever path each takes. A block
delivered from the micro-op cache waits until every older block has left the
decoders. On acceptance of ``fence.i`` or ``sfence.vma`` every block is
invalidated in the invalidate cycle, and a block decoded before the fence is
never filled after it. Clearing CTRL[0] stops lookups and fills; blocks
already filled stay valid and are used again when CTRL[0] is set.
Setting CTRL[0] never makes a loop take more cycles than with CTRL[0] clear.

From a backend redirect in cycle 0 to the first micro-op at rename on a
micro-op cache hit takes at most 5 cycles when rename is ready.

Errors
------

==========================================  ===========================================
Condition                                   Outcome
==========================================  ===========================================
AXI SLVERR or DECERR                        Access-fault micro-op, nothing installed
Walker page fault, or X or U check failed   Page-fault micro-op (cause 12)
Walker access fault                         Access-fault micro-op (cause 1)
Fault on the second half of an instruction  Fault micro-op at the instruction,
straddling windows, lines or pages          ``tval_next`` set
Invalid fetch address                       See below
Illegal encoding                            Illegal-instruction micro-op with raw bits
==========================================  ===========================================

Invalid fetch addresses
~~~~~~~~~~~~~~~~~~~~~~~

Every fetch block starts at an address that is checked against the
translation mode in force when the block is predicted. The address is not
valid when bits 63:47 are not all equal; in Sv39, also when bits 47:38 are
not all equal; in Bare mode or machine mode, when bits 63:44 are not zero.
The rule applies to every block start: ``reset_pc``, a backend redirect
target, the start of the next window after a block that ends not taken, and
the target of a predicted or early-redirected taken exit.

Addresses are held as bits 47:0. A block start formed by adding an offset to
the address ``a`` of a block or instruction stands for the 64-bit sum of the
sign-extended ``a`` and the offset. This covers the next window, the
fall-through, and the target of a ``BR``, ``JAL`` or ``CALL``, whether it is
computed by predecode or the micro-op cache or read from a BTB or micro-BTB
entry. When the sum is not the sign extension of its bits 47:0 (48-bit
overflow), the start is not valid in any mode. For the 48-bit result ``t``
this is the case exactly when ``a[47] != t[47]`` and ``t[47] != t[46]``, and
bits 63:48 of the sum are then copies of ``a[47]``. Sequential fetch from the
last window below 2^47 therefore continues at 0x0000_8000_0000_0000, and a
jump near the bottom of the upper half with a target below
0xFFFF_8000_0000_0000 lands at 0xFFFF_7FFF_xxxx_xxxx. Neither is valid. A sum that wraps at 2^64,
such as the next window after 0xFFFF_FFFF_FFFF_FFE0, is 0 and is checked as
usual. F2 overrides F0 when the two disagree on whether the target
overflowed.

The target of a ``JALR``, ``ICALL`` or ``RET`` exit (BTB, ITTAGE or return
stack) is predicted as the sign extension of its bits 47:0. A return
address or indirect target that has no such form is therefore mispredicted,
and the backend's redirect to it is checked as a redirect target.

A block that starts at an invalid address produces one fault micro-op at its
start with cause 12 under translation and 1 otherwise, and no further
micro-op until the next redirect. The micro-op ``pc`` holds bits 47:0 of the
start address and ``imm[15:0]`` holds bits 63:48, so the run-off start
0x0000_8000_0000_0000 has ``pc`` 0x8000_0000_0000 and ``imm`` 0. For a
redirect target whose bits 63:48 are not all equal, ``imm[15:0]`` holds 16
copies of its bit 63, and so does a ``reset_pc`` of that form. A block
predicted on a path that is later redirected produces nothing, like any
other discarded block.

When the block before it ends with the first half of a 32-bit instruction,
the invalid block delivers no micro-op of its own. The one fault micro-op is
then that instruction's, at its ``pc`` with the same cause and ``tval_next``
set, so the trap value is the invalid start address.

