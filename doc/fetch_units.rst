Fetch units
===========

The fetch pipeline ``hf_fetch`` instantiates the instruction TLB
``hf_itlb`` and the instruction cache ``hf_icache``. This section gives the
behaviour of the two inner units as seen at their ports, so that they can be
tested on their own, and then the fetch pipeline that drives them. All ports
are synchronous to ``clk``. Reset (``rst_n`` low) is synchronous and clears
every valid bit and every busy flag.

hf_itlb
-------

The ITLB holds 48 translations in flops, fully associative. A lookup
compares ``lk_va`` with the entries as they stand at the start of the cycle,
and its answer is loaded into the answer registers at the end of that cycle
when ``lk_load`` is high. The ``lk_*`` outputs are these registers, so the
answer of a lookup in cycle n is seen from cycle n+1 and held until the next
load. A miss under translation starts a page-table walk in the lookup cycle,
and the walked leaf is written into an entry so that a later lookup hits.
Walk responses are reported one cycle after they arrive, also from
registers.

The entry registers load only when a response fills an entry, the walk
registers only when a walk starts, a request is sent or ``satp`` MODE or
ASID changes, the answer registers only with ``lk_load`` and the walk
report fields only with a response.

Ports
~~~~~

====================  ===  =====  ==========================================================
Port                  Dir  Width  Description
====================  ===  =====  ==========================================================
clk                   in   1      Clock
rst_n                 in   1      Synchronous reset, active low
priv                  in   2      Privilege of fetch (0 U, 1 S, 3 M)
satp                  in   64     MODE[63:60], ASID[59:44]; PPN is not used
lk_valid              in   1      A lookup of ``lk_va`` that may start a walk
lk_load               in   1      Load the answer registers with this cycle's lookup
lk_va                 in   48     Virtual fetch address
lk_hit                out  1      The answer is final: ``lk_ppn`` or a fault
lk_fault              out  1      The fetch faults (valid with ``lk_hit``)
lk_cause              out  4      1 access fault, 12 page fault
lk_ppn                out  32     PA[43:12] (valid with ``lk_hit`` and not ``lk_fault``)
lk_wait               out  1      Miss; walk ``lk_walk_id`` will answer for this page
lk_walk_id            out  1      Walk to wait for
wk_done               out  1      A walk response arrived in the cycle before (stale
                                  ones included)
wk_done_id            out  1      Its tag
wk_done_fault         out  1      The walk failed; the waiting fetch faults
wk_done_cause         out  4      1 access fault, 12 page fault
flush_valid           in   1      ``sfence.vma`` pulse
flush_addr_valid      in   1      Invalidate by address
flush_addr            in   48     Virtual address of rs1
flush_asid_valid      in   1      Invalidate by ASID
flush_asid            in   16     ASID of rs2
m_ptw_req_*           out         Walker request, as in the interface specification
s_ptw_rsp_*           in          Walker response, as in the interface specification
ev_miss               out  1      A walk was started in the cycle before
====================  ===  =====  ==========================================================

The answer is a function of ``lk_va``, ``priv``, ``satp`` and the state in
the lookup cycle, and does not depend on ``lk_valid``, except that the
answer for a walk started in that cycle requires ``lk_valid``. Without it
that case is a retry. An answer with ``lk_hit`` and ``lk_wait`` both low is
a retry, and the caller looks up again later. A fill, an ``sfence.vma`` or a
``satp`` change after the lookup cycle does not change a loaded answer.
``lk_hit`` and ``lk_wait`` are reset to 0. The table below gives the answer
of a lookup in its cycle.

Lookup
~~~~~~

Translation is active when ``priv`` is not M and ``satp`` MODE is 8 (Sv39)
or 9 (Sv48). Other MODE values are treated as Bare.

=====================================================  ======================================
Condition (first match)                                Answer
=====================================================  ======================================
No translation, ``lk_va[47:44]`` not zero               hit, fault, cause 1
No translation                                          hit, ``lk_ppn = lk_va[43:12]``
Sv39 and ``lk_va[47:38]`` not all equal                 hit, fault, cause 12
An entry matches                                        hit; fault with cause 12 if the entry's
                                                        X is 0, or ``priv`` is U and U is 0, or
                                                        ``priv`` is S and U is 1
A walk in flight, not stale, covers the page            ``lk_wait``, ``lk_walk_id`` = its tag
A walk can be started this cycle (below)                ``lk_wait``, ``lk_walk_id`` = the new tag
Otherwise                                               retry
=====================================================  ======================================

An entry matches when it is valid, its Sv48 flag equals the current mode, its
global bit is set or its ASID equals ``satp`` ASID, and its virtual page
number equals ``lk_va[47:12]`` in the bits above its page size (level 0
compares bits 47:12, level 1 bits 47:21, level 2 bits 47:30, level 3 bits
47:39). A walk covers a page when its virtual page number equals
``lk_va[47:12]`` in all 36 bits. A walk whose response arrives in the
lookup cycle still covers the page, and the answer names its tag, because
``wk_done`` reports that response in the next cycle, the first in which the
answer is seen. A caller that waits on the tag therefore never misses the
report, and a fault response is not followed by another walk for the same
lookup. The physical page is PTE PPN bits 31:0 with
the bits below the page size taken from ``lk_va``; PTE PPN bits 43:32 and the
low PPN bits of a superpage are ignored.

Walks
~~~~~

There are two walk tags, 0 and 1, each busy from the cycle after its start
to the end of its response cycle. A walk is started when ``lk_valid`` is
high, translation is active, the address is canonical, no entry matches, no
busy tag that is not stale covers the page and a tag is free. A stale walk of
the same page does not block a new walk, because its response will be
dropped. The lowest free tag is used. Its request, with ``m_ptw_req_id`` and ``m_ptw_req_vpn = lk_va[47:12]``, is presented from the
next cycle when the port is idle or its request is accepted in the start
cycle, else as soon as that request is accepted. Requests are presented in
the order the walks started, and ``m_ptw_req_valid`` stays high with a
stable payload until ``m_ptw_req_ready``. ``m_ptw_req_valid`` is low while
``rst_n`` is low.

Every response frees its tag in its arrival cycle and raises ``wk_done``
in the next cycle. A response of a stale walk (see sfence.vma) writes
nothing and has ``wk_done_fault`` low. Otherwise status 1 gives
``wk_done_fault`` with cause 12, status 2 with cause 1, and status 0 writes
the leaf into an entry with ``wk_done_fault`` low. Staleness is decided in
the arrival cycle. The entry is visible to lookups from the cycle of
``wk_done``, so a block woken by it hits when it looks up again.
The written entry takes the ASID and mode of ``satp`` and G, X and U from
the PTE. A leaf whose X or U bits fail the check is still written, so the
next lookup hits with a page fault.

A change of ``satp`` MODE or ASID from one cycle to the next acts on the
walks as ``flush_valid`` does and leaves the entries alone. Every walk in
flight in that cycle is marked stale, a response in that cycle is dropped,
and no walk in flight covers a page for a lookup in that cycle, so the lookup
may start a new walk. A walk started in that cycle is not stale. A filled
entry therefore always carries the MODE and ASID under which its walk
started. The PPN field is not compared, because software must execute
``sfence.vma`` before it points an ASID at other tables.

The entry written is the first of:

#. the lowest-numbered valid entry that matches the walked address (so no two
   entries ever match one address),
#. the lowest-numbered invalid entry,
#. the entry named by a round-robin pointer, which then advances by one and
   wraps from 47 to 0.

sfence.vma
~~~~~~~~~~

``flush_valid`` acts at the end of its cycle. Every walk then in flight, and
one started in the same cycle, is marked stale. Entries are invalidated as
follows. An entry covers the flush address when its page, at its own size,
contains ``flush_addr``.

===========  ===========  ===============================================
addr_valid   asid_valid   Entries invalidated
===========  ===========  ===============================================
0            0            All
1            0            Those covering ``flush_addr``, global included
0            1            Those with ASID ``flush_asid`` and G clear
1            1            Those covering ``flush_addr`` with ASID
                          ``flush_asid`` and G clear
===========  ===========  ===============================================

A fill from a response in the same cycle as ``flush_valid`` is dropped
because that walk is stale.

hf_icache
---------

The cache holds 64 KiB in 4 ways of 256 sets with 64-byte lines. The set
index is ``VA[13:6]``, so bits 13:12 come from the virtual address, and the
tag is ``PA[43:12]``. Each way has one 256 x 32-bit tag array and two
256 x 256-bit data arrays, one per half line, all single-port
(``hf_ram_sp``). Valid bits are flops. A read takes one cycle and its result
is compared in the next. The sizes of build E are given below (Build E).

Ports
~~~~~

==================  ===  =====  ==============================================================
Port                Dir  Width  Description
==================  ===  =====  ==============================================================
clk                 in   1      Clock
rst_n               in   1      Synchronous reset, active low
rd_valid            in   1      Read the four tags and the data of ``rd_ways``
rd_ready            out  1      Low in the completion cycle of a buffer that installs (see
                                Refill); no read then, nor in a reread cycle
rd_protect          in   1      IF1 holds the first block of a redirect or its successor;
                                completions wait (see Refill)
rd_set              in   8      ``VA[13:6]``
rd_half             in   1      ``VA[5]``: the window of the line
rd_ways             in   4      Data ways to read (one or all four)
rd_probe            in   1      The read is a prefetch probe: tags only, no data way
pf_room             out  1      At least two miss buffers are free
cmp_valid           in   1      The previous read belongs to a live fetch; a miss allocates
cmp_tag             in   32     ``PA[43:12]`` of the previous read
cmp_hit             out  1      A valid way holds the line
cmp_way             out  2      The hit way
cmp_way_read        out  1      The hit way was among ``rd_ways``
cmp_reread_ok       in   1      The compared block may have its hit way read in this cycle
cmp_reread          out  1      The line hit in a way that was not read (see Reread)
cmp_data            out  256    The half line from the hit way (with ``cmp_way_read``)
cmp_wait            out  1      Miss; the block waits for buffer ``cmp_id``
cmp_id              out  3      Miss buffer (also the ARID)
ev_miss             out  1      A demand miss allocated a buffer in the cycle before
fl_valid            out  1      Buffer ``fl_id`` completed and is freed
fl_id               out  3      The buffer
fl_install          out  1      The line was installed in way ``fl_way``
fl_way              out  2      Way written
fl_error            out  1      A beat had SLVERR or DECERR; nothing installed
hold                in   8      Held buffers still needed by a woken block (bit per buffer)
ev_pf_issue         out  1      A probe allocated a miss buffer in the cycle before
ev_pf_used          out  1      A demand access used a prefetched line in the cycle before
ev_pf_evict         out  1      An install of the cycle before replaced a prefetched line
                                that was never used
ev_pf_drop          out  1      One prefetched line invalidated unused is counted
inv_all             in   1      ``fence.i``: invalidate every line
nofill_all          in   1      ``fence.i``: mark every busy buffer no-fill
m_axi_ar*           out         Read address channel
m_axi_r*                        Read data channel
==================  ===  =====  ==============================================================

Read and compare
~~~~~~~~~~~~~~~~

A read is performed in a cycle with ``rd_valid`` and ``rd_ready`` high. It
enables the four tag arrays and the data arrays of ``rd_ways`` for the half
``rd_half``, or no data array for a probe. Every other cycle, except a
reread (below), leaves the arrays idle. The arrays are macros whose read
data is undefined after an idle cycle, so the ``cmp_*`` outputs are valid
only in the cycle after a read or a reread, and the caller compares only
then. The icache checker asserts these enables (``a_arrays_idle``,
``a_probe_reads_no_data``, ``a_read_ways_only``), and the RAM checker
fails a run that uses array data after an idle cycle (``a_idle_lost``).

In the cycle after a read, ``cmp_hit`` is set when a way whose valid bit is
set in that cycle holds ``cmp_tag``, or when a held miss buffer (below) holds
the line ``{cmp_tag, set}``. A held buffer takes precedence: ``cmp_way`` is
the way it installed, ``cmp_way_read`` is 1 and ``cmp_data`` comes from the
buffer. When the arrays hold the line as well, it sits in the way that
the buffer installed and holds the buffer's data, which the checker asserts
(``a_held_way_agrees``, ``a_held_data_agrees``), so the cache merges the two
answers without a select. A read in the cycle of ``inv_all`` or later sees
no line in the arrays. A line installed in a cycle is seen by reads of the following cycles.
``cmp_data`` holds parcel ``i`` of the window at bits ``[16i+15:16i]``.
A probe reads no data way, so ``cmp_way_read`` is 0 after a probe that hits
in the arrays.

Reread
~~~~~~

``cmp_reread`` is high in a compare cycle of a demand read in which the line
hits in a way that was not among ``rd_ways``, no held buffer holds it and
no buffer completes with an install. It depends on the compare and on flops
of the cache only. When ``cmp_valid`` and ``cmp_reread_ok`` are also high,
the cycle is a reread: the four tag arrays and the data array of the hit
way are read again for the same set and half, and no read is performed,
whatever ``rd_valid`` and ``rd_ready`` show. The caller forms the same
condition and presents no read then. No line is installed in a reread
cycle, so the compare of the next cycle sees the same tags: with
``cmp_valid`` high it reports the same hit, ``cmp_way_read`` is 1 and
``cmp_data`` comes from the reread. The checker asserts that a reread
enables the four tag arrays and exactly one data array
(``a_reread_one_way``).

Miss buffers
~~~~~~~~~~~~

A buffer is free, busy (allocated and waiting for its burst) or held. In a
compare cycle of a demand read with ``cmp_hit`` low, the busy buffers are
searched for the line ``{cmp_tag, set}``. The set is
part of the key because a line can be cached under two virtual colours. The
outcome is the first that applies:

================================================  ==========================================
Condition                                         Outcome
================================================  ==========================================
A busy buffer that is not no-fill holds the       Merge: ``cmp_wait``, ``cmp_id`` = that buffer
line and does not complete in this cycle
Such a buffer completes in this cycle             Retry: all outputs low
A buffer is free                                  Allocate the lowest free buffer:
                                                  ``cmp_wait``, ``cmp_id``
Otherwise                                         Retry
================================================  ==========================================

``cmp_wait`` and ``cmp_id`` give this outcome whenever ``cmp_hit`` is low,
whether or not ``cmp_valid`` is high, and have no meaning while ``cmp_hit``
is high. Only a compare with ``cmp_valid`` high merges or allocates. An
allocation raises ``ev_miss`` in the next cycle.

A no-fill buffer never matches, so a later miss to its line allocates a
fresh buffer. A buffer is busy from its allocation to the end of its
``fl_valid`` cycle.

A buffer whose line is installed is held from the cycle after ``fl_valid``.
It stays held while its bit of ``hold`` is high and is freed at the end of
the first cycle in which that bit is low or ``inv_all`` is high. A held
buffer answers compares of its line as described above, so a block woken by
the install reads its data from the buffer even when later installs have
replaced the line in the arrays. A held buffer is not free for allocation.

A compare of a probe (``cmp_valid`` high after a read with ``rd_probe``)
never waits and never raises ``cmp_wait`` or ``cmp_alloc``:

================================================  ==========================================
Condition (first match)                           Outcome
================================================  ==========================================
``cmp_hit``                                       Nothing
A busy buffer that is not no-fill holds the line  Nothing
``pf_room`` (two or more buffers free)            Allocate the lowest free buffer as a
                                                  prefetch buffer, ``ev_pf_issue``
Otherwise                                         Nothing
================================================  ==========================================

A prefetch buffer issues its burst and installs like any other. A demand
miss that merges into it turns it into a demand buffer and raises
``ev_pf_used``.

Refill
~~~~~~

Every allocated buffer issues one read burst with ``ARID`` equal to its
index, ``ARADDR = {cmp_tag, set[5:0], 6'b0}``, ``ARLEN`` 3, ``ARSIZE`` 4,
``ARBURST`` 1, ``ARCACHE`` 4'b0010 and ``ARPROT`` 3'b100. ``ARVALID`` is held
with a stable payload until ``ARREADY``. Bursts of different buffers may be
issued in any order; each allocated buffer issues exactly one, and one
allocated while the address channel is idle is presented in the next
cycle. ``ARVALID`` is low while ``rst_n`` is low and ``RREADY``
equals ``rst_n``.

R beats are accepted in any interleaving of IDs and counted per buffer; beat
``k`` holds bytes ``16k`` to ``16k+15`` of the line. In the cycle after its
fourth beat a buffer enters a three-entry completion queue, in the order of
the last beats. The head of the queue completes in a cycle in which
``rd_protect`` is low, or in which it has waited two cycles in the queue, and
``fl_valid`` pulses for it in that cycle. Without ``rd_protect`` a buffer
therefore completes one cycle after its fourth beat, and never later than
three cycles after it. The queue cannot overflow, because at most one buffer
enters it in a cycle and none stays in it for more than three cycles. The
icache checker asserts these rules (``a_completion_queued``,
``a_completion_prompt``, ``a_protect_waits``, ``a_completion_bound``,
``a_completion_order``).

In the completion cycle, if no
beat had an error and the buffer is not no-fill, the line is written into
the set it was allocated for, its valid bit is set, ``fl_install`` is high
and ``rd_ready`` is low. With an error, ``fl_error`` is high and nothing is
written. A no-fill buffer completes with ``fl_install`` and ``fl_error``
low, whether or not a beat had an error. ``nofill_all`` in a buffer's
completion cycle does not change that completion.

The way written is the lowest-numbered invalid way of the set, else the
pseudo-LRU victim of the set. Each set has three bits ``b2 b1 b0``, cleared
by reset and left alone by ``inv_all``. The victim is way ``{1, b0}`` when
``b2`` is set and way ``{0, b1}`` otherwise. A use of way ``w`` sets ``b2``
to ``!w[1]`` and then ``b0`` (for ``w[1]`` set) or ``b1`` (for ``w[1]``
clear) to ``!w[0]``. Every compare with ``cmp_valid`` and ``cmp_hit`` high
is a use of ``cmp_way`` (a hit through a predicted way, a probe hit and a
held-buffer hit included), and every install is a use of the way written.
The victim is taken from the state at the start of the install cycle, and a
compare hit in that cycle is applied before the install.

Prefetched lines
~~~~~~~~~~~~~~~~

Each line has a prefetch bit, cleared by reset and ``inv_all``. An install
from a prefetch buffer sets it and any other install clears it. A demand
compare (``cmp_valid`` after a read without ``rd_probe``) that hits a line
with the bit set in the arrays, and not in a held buffer, clears it and
raises ``ev_pf_used``. An install that replaces a valid line whose bit is
still set raises ``ev_pf_evict``, unless the demand compare of the same
cycle has just used that line. At ``inv_all`` the lines whose bit is set,
after that cycle's compare, are added to a drain count, which raises
``ev_pf_drop`` in each following cycle and counts down by one, so every
prefetched line ends as used, evicted or dropped exactly once. The events
``ev_pf_issue``, ``ev_pf_used`` and ``ev_pf_evict`` leave registers and are
high in the cycle after the compare or install that raises them.

fence.i
~~~~~~~

``inv_all`` clears every valid bit and prefetch bit at the end of its
cycle and frees every held buffer. A buffer that completes in the cycle of
``inv_all`` writes nothing, touches no replacement state and is not held
afterwards, but ``fl_install``, ``fl_error`` and ``rd_ready`` report it as
without ``inv_all``, because they leave flops. ``hf_ctl`` raises
``inv_all`` only while ``fence_hold`` empties the fetch pipeline, so no
block acts on that report. ``nofill_all`` marks no-fill every buffer that is
busy in its cycle and a buffer allocated in that cycle. A no-fill buffer
keeps accepting its beats and completes as above.

Build E
~~~~~~~

The icache of build E holds 32 KiB in 4 ways of 128 sets with 64-byte lines
and delivers 16-byte windows. It keeps the timing and every rule above. The
set index is ``VA[12:6]``, so only bit 12 comes from the virtual address, and
a line holds four windows. Three ports change width:

=========  ===============  ======================================================
Port       Width in E       Description
=========  ===============  ======================================================
rd_set     7                ``VA[12:6]``
rd_half    2                ``VA[5:4]``: the window of the line
cmp_data   128              The window from the hit way or held buffer
=========  ===============  ======================================================

Each way still has one tag array and two half-line data arrays, now of 128
rows (128 x 32 and 128 x 256 bits), so an install writes one row of each
array in one cycle as in P. A read enables the half-line array named by
``VA[5]`` and the compare takes the window named by ``VA[4]`` from it. The
read therefore enables 256 bits for a 128-bit window. Splitting each half
into two window arrays would halve that, but it doubles the number of data
macros, and with 128 rows every data macro is half used either way. The
miss buffers, the refill, the AXI4 bursts, replacement and the prefetch bits
are those of P, because they work on whole lines.

Fetch pipeline
--------------

``hf_fetch`` takes blocks from the FTQ head and delivers them in FTQ order,
either as one window per block (32 bytes in P, 16 in E) to predecode or, on
a micro-op cache hit, to the delivery stage of the micro-op cache in
``hf_uopc``. It contains the following modules:

=====================  ========================================================
Module                 Contents
=====================  ========================================================
``hf_fetch_issue``     IF0 selection between the FTQ head, a buffered block
                       and a replay; micro-op cache lookup address; IF1
                       registers and the array read controls
``hf_fetch_if2``       IF2 registers, the IF2 outcome (hit, fault, wrong way,
                       delivery, hand-over)
``hf_fetch_buffer``    Four-entry fetch buffer with the status of every block,
                       copies of the fields of the block in IF2, the record of
                       the last delivered block for straddles
``hf_fetch_waypred``   Predicted way of a new block and the way tables
``hf_fetch_outq``      Four-entry output queue to predecode
``hf_fetch_track``     Instance of the buffer, the way predictor, IF2 and the
                       output queue, with the output queue entry and the
                       hit-way write-back register
``hf_prefetch``        Fetch-directed prefetch probes
=====================  ========================================================

========  ====================================================================
Stage     Work
========  ====================================================================
IF0       Dequeue the FTQ head into the fetch buffer, or pick a buffered
          block for replay; choose the predicted way; look up the micro-op
          cache tags
IF1       On a micro-op cache hit, read its data ways and leave the ITLB and
          icache idle; otherwise ITLB lookup, icache tag and data read (one
          data way when a way is known or predicted and way prediction is
          enabled, else four)
IF2       Micro-op cache full tag check and hand-over to its delivery stage;
          or physical tag compare, miss handling, delivery into the output
          queue
========  ====================================================================

Every dequeued block is held in a four-entry fetch buffer until it is
delivered, so a block that misses, waits for a walk or reads the wrong way
can be replayed without asking the FTQ again. Blocks are delivered strictly
from the head of the buffer. A block that is not at the head when it reaches
IF2 only records its outcome (a probe), which lets a miss of a younger block
start its refill, or merge, while an older block waits. A block waiting for a
walk or a refill is woken by ``wk_done`` or ``fl_valid`` and then issued
again from the head. When IF2 finds the line of the head block in a way that
was not read, the icache reads that way in the same cycle (a reread), the
block stays in IF2 for one more cycle and is delivered then, and IF1 holds
its block for that cycle. A wrong way therefore costs one cycle. If the
reread is not possible (a line is installed in that cycle), the block goes
back to IF1 with the hit way and is delivered two cycles late. A block that
is not at the head records the hit way and reads only that way when it is
issued again, also when it is issued in the cycle of its own compare.

Blocks are issued from the buffer in FTQ order. A block that fails at the
head, or waits behind a head held by the micro-op cache delivery stage, sends
the issue order back to itself, unless it is held behind a head that waits
(Blocks held behind a waiting head, below). A block taken from the FTQ while buffered
blocks are still to be issued (behind a block waiting for a refill, for
example) is only a probe and is issued again in its turn. A block taken in
the cycle of a redirect that drops every buffered block still to be issued
is next in order and is issued once. A second copy right behind it would be
sent back with it at every failure, and the younger block issued after both
copies could then reach the delivery stage while the issue order fetches it
again through the icache.

In E, ``fq_ready`` is low while the loop buffer supplies (``uc_supply``),
the wait is armed, the FTQ head is not final (``fq_final``), it is not in
its F2 cycle (``fq_in_f2``) with a loop-buffer hit or a matching start and
no buffered block to issue, no redirect arrives and no block issued on trial
fails in IF1. It is also low in the cycle in which the override keeps a
block issued on trial (Build E document, Loop buffer, Supply). A buffered
block is issued as usual. The flags leave registers, the hit and the start
match come from the IF0 lookup, and P has none of them.

An override that changes the shape of a loop-buffer block in IF1 turns it
into an icache block in that cycle (``if1_convert``), from the override
registers of ``hf_bpu`` and the IF1 registers. A block issued on trial is
converted in its first IF1 cycle unless the override of that cycle gives it
the shape of its record, which ``hf_fetch_issue`` keeps from the issue
(``if1_try_reg`` and the record registers beside it). The conversion selects the
ITLB and tag address and bars prefetch probes, and the drop broadcast
reaches only the read enables through ``if1_kill``, as for every block.

======================  ======================  ==========================================
Register                Module                  Content
======================  ======================  ==========================================
``wait_armed_reg``      ``hf_fetch_issue``      The wait is armed: set by a redirect
                                                without ``rd_all`` while ``uc_supply`` is
                                                high, or by one that drops the block
                                                whose IF0 issue without a hit ended the
                                                supply in the cycle before. Cleared by
                                                one with ``rd_all`` and by reset
``miss_end_reg``        ``hf_fetch_issue``      An IF0 issue without a hit ended a running
                                                supply in the previous cycle, with no
                                                redirect in that cycle
``miss_end_ptr_reg``    ``hf_fetch_issue``      FTQ pointer of that issue
``if1_final_reg``       ``hf_fetch_issue``      The final prediction of the IF1 block is
                                                in the FTQ
``restart_reg``         ``hf_fetch_issue``      A backend redirect arrived in the
                                                previous cycle, so the FTQ rewinds in
                                                this one
``if1_try_reg``         ``hf_fetch_issue``      The IF1 block was issued on trial in the
                                                previous cycle
``if1_try_end_reg``     ``hf_fetch_issue``      End parcel of the record of that block
``if1_try_taken_reg``   ``hf_fetch_issue``      Taken flag of that record
``if1_try_target_reg``  ``hf_fetch_issue``      Start of the record after it, bits 47:1
``if1_try_open_reg``    ``hf_fetch_issue``      The block's own shape runs to its window
                                                end not taken
``fetch_in_f2_reg``     ``hf_ftq``              The FTQ head is the block in F2
                                                (``fq_in_f2``)
``lb_stale_reg``        ``hf_fetch_issue``      Per entry: the block was converted, so
                                                its record index is not used again
``lk_ptr_reg``          ``hf_fetch_issue``      Per entry: FTQ pointer, for the override's
                                                rewrite of the lookup target copy
``open_ptr_reg``,       ``hf_fetch_issue``      The block issued last and whether it is
``open_valid_reg``                              still held
``open_issued_reg``,    ``hf_fetch_issue``      Per entry: issued since allocation, and
``open_icache_reg``                             through the icache
======================  ======================  ==========================================

The buffer holds consecutive FTQ blocks, and the FTQ depth (48) is a
multiple of its four entries, so a block is kept in the entry named by bits
1:0 of its FTQ pointer and bits 3:2 serve as its epoch. A new block's entry
and epoch are thus known from ``fq_ptr`` alone, whatever the redirect and
the delivery of the same cycle remove. A copy of a block in IF1 or IF2 is
valid only while the entry it names holds the same epoch, which ignores a
copy left behind when its entry is reused. An entry reused with the same
pointer after a redirect has the same epoch, but that redirect has dropped
every copy of the block it replaces. The fields of the block in IF2 (end,
direction, target and the micro-op cache failure flag) are copied into
registers of the buffer in the cycle the block enters IF2 and follow later
writes of its entry. Whether the entry still holds the block (inside the
buffer, same epoch) and whether it is the head or the entry after it are
registered from the state that follows each cycle, so IF2 reads all of them
from flops.

A block woken by an install keeps the miss buffer it waited on. The fetch
pipeline drives the buffer's bit of ``hold`` while the block is in the fetch
buffer with status ready, so the buffer stays held and the block's next read
takes its data from the buffer. Installs into the same set in the meantime
cannot make it miss again. A block at the head of the fetch buffer that
waits on a refill is pushed into the output queue, or delivered from the
micro-op cache, at most 12 cycles after the refill's last R beat, not
counting cycles in which the output queue holds a block that predecode does
not take or the delivery stage holds the block. The exception is a block
whose translation has left the ITLB in the meantime and must be walked
again. The bound is checked by ``a_refill_delivery_bound`` in
``dv/fetch/hf_refill_checker.sv``. The largest value seen, and the largest
with the delivery-stage cycles counted, are printed at the end of every run
that has one. Without other traffic the block is pushed 4 cycles after the
last beat: woken in the cycle after it, issued, read and compared in the
next three. Each install in between holds IF1 for a cycle.

``rd_protect`` is driven by a register that is loaded with every block that
enters IF1 and kept while IF1 holds it. It is set for the first issue of a
block that is the first block of a backend redirect, or that follows such a
block in sequence (in the same window or the next one, behind a block
without a taken branch). A block dequeued while IF1 is held keeps the flag
in its fetch buffer entry until it is issued. The register is clear for
every other block, for the first block of a predecode or F2 redirect, for a
replay and for a block issued again after a miss or a walk. An install waits
while these two blocks are in IF1, so a refill that completes right after a
redirect does not delay the redirect's first micro-op (see Redirect to
rename in the architecture). A block woken by the refill is delayed by two
cycles at most, within the 12-cycle bound above.

Prefetch probes (below) share the ITLB lookup and the tag port. A probe is
issued only in a cycle in which IF1 holds no icache block, no reread takes
place and ``rd_ready`` is high. An icache block that waits in IF1 keeps the
port too, so its answer registers stay its own. The ITLB is then looked up
with the probe's address, ``lk_valid`` low and ``lk_load`` high, so a probe
never starts a walk. A block that a redirect kills in IF1 makes no read, but
it keeps the lookup address and the port in that cycle, so the redirect
reaches neither. The compare of a probe takes the cycle after it, in which
no demand compare can occur. Micro-op cache hits leave the tag port idle and
so leave it to probes.

The ITLB answer registers load once for each icache block in IF1, in its
first IF1 cycle that is not a reread, and with the tag read of a probe. IF2
and P2 read the answer that the registers hold, which for a block that left
IF1 at once is the lookup of the cycle before. A redirect that kills the IF1
block does not stop the load, so the late drop stays off the enable, and the
next block looks up for itself. In a reread cycle IF1 holds and no probe
reads, so the rereading block keeps its translation for its second compare.
The reread is
``cmp_reread && cmp_valid && cmp_reread_ok``, formed in ``hf_fetch_track``
from the icache's report and the two inputs it drives, because the icache
takes no read in that cycle.

The predicted way is the FTQ's way when it gives one. hf_bpu gives the FTQ
the way that the micro-BTB entry of the preceding block holds for its
successor, or, for the first block after an override, the target or
fall-through way that the BTB returned at F2. It gives none for the first
block after a backend or predecode redirect. Otherwise, for a block that
follows the previous block sequentially, it is that block's way when both lie
in one line, and the next-line way table's entry for the previous block's set
and way when the block starts a new line. The previous block's way is its
predicted way until IF2 finds its line, and its hit way from then on. The
next-line table holds a valid bit and a way for each of the 1,024 lines (512
in E). It is read in the block's IF0 from flops that hold the set and way of the
previously dequeued block, and it is written when IF2 delivers a block that
starts the line after the one delivered before it.

Both way tables are written one cycle after IF2, from a register that holds
the index and the hit way, so that the tag compare does not drive the
enables of every entry. A read of the entry that this register is about to
write takes the register's way, so the tables behave as if written at the
end of IF2.

The first block after a redirect (``rd_valid``) that has no way from the FTQ
reads all four data ways. It is the first block dequeued after the redirect
that is younger than the block the redirect names, or any block after a
redirect that drops everything, so blocks that survive the redirect and are
dequeued later keep the rules above. The next block reads all four ways as
well when it follows the first block sequentially and is dequeued before IF2
has found the first block's line. Later blocks use the rules above, with the
first block's hit way once it is found. This keeps a stale way out of a
redirect's first window and out of the window that completes a 32-bit
instruction at its last parcel, which the redirect latency budget of an
icache hit leaves no cycle for. The fetch port does not tell an override from
a predecode redirect, so the first block of an override whose BTB entry has
no way reads four ways as well. A redirect also ends the sequential relation
to the last dequeued block when it discards that block.

A block that none of these rules covers, such as a sequential block entering
a line with no next-line entry, takes the set way table's entry for its own
set. This table holds a valid bit and the hit way of the last block delivered
from each of the 256 sets (128 in E), and it is written whenever IF2
delivers a block without a fault. It is read in IF0 with the block's start address. Its
valid bits are cleared only by reset, because a stale way costs a reread and
nothing else.

A block that took its way from the block ahead of it in the same line (never
the first block after a redirect) takes that block's hit way when IF2 finds
it: in the fetch buffer, unless the block
has found its own way, and in IF1 when the block is held there behind the
reread of the block ahead. A block that a redirect drops in IF1 is not held,
and the block issued in that cycle replaces it. The new block may carry the
dropped block's pointer, slot and epoch, so a dropped copy left in IF1 would
be fetched and delivered as the new block.

Delivered blocks wait in a four-entry output queue for ``fp_ready``. Issue
into IF1 is allowed only while the queue and the two stages cannot overflow
it, so IF2 never stalls. A redirect removes the discarded blocks from every
stage, the fetch buffer and the output queue in its own cycle, and
``fence_hold`` empties all of them. A backend redirect discards every block
here in the cycle it arrives. The hand-over of a micro-op cache hit to the
delivery stage (``uc_take``) does not test the redirect of its cycle: the
delivery stage does not keep a block that the redirect of the hand-over
cycle drops, and ``fence_hold`` empties the stage, so the late drop
broadcast only clears a valid bit there. In the fetch buffer the redirect
tests every entry on its own, and the number of entries that survive only
selects among next states formed ahead for every count.

The queue offers its head to predecode from flops. ``fp_valid`` is set
whenever the queue holds a block, also in the cycle a redirect or
``fence_hold`` drops that block, and predecode tests the head against the
redirect itself. A block is pushed only when every older block in the queue
survives, so it always lands in the slot after the tail. That slot is
written in every cycle in which IF2 holds a block, and the push only
advances the count.

The hit way of a block delivered through the icache is written into the
block's FTQ entry (``hw_valid``, ``hw_ptr``, ``hw_way``) from a register, one
cycle after delivery. Training reads a block's own hit way only after the
block commits, when it has always been written. The hit way of the next
block (``tr_next_way``) gives the BTB entry its target or fall-through way
and the micro-BTB entry the way of its successor, and it is used only when
present. A block trained before that way is written, which includes the
cycle after the next block's delivery, keeps the ways its entries held.
This costs at most a reread or a four-way read later. Training is not held
for the write, because the hold would make ``tr_valid`` depend on the
``hw_ptr`` input of ``hf_ftq``, and the timing budget allows no path from a
unit input to a unit output.

Blocks held behind a waiting head
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The micro-op cache delivery stage (the loop buffer's in E) raises its wait
flag (``uc_wait``) from its registers when its block cannot leave in the
cycle. Under the flag IF1 keeps its block and IF0 issues none in two cases:
IF2 holds a micro-op cache block right after the head (section Micro-op
cache), or IF1 holds a block right after the head that is not a micro-op
cache block (an icache block or a fault block). The second case is
registered in the fetch buffer from the state that follows each cycle, like
the position flags of the IF2 block, so the hold depends on flops and the
wait flag alone. The first cycle in which the flag is low is the release.
A held block reads no icache array before the release. It reads the tag and
data arrays in the release cycle, or in the first cycle after it without an
install or a walk report for it, and enters IF2 at the end of that cycle, so
its compare uses a read of the cycle before, as for every other block.

In P an icache block or a fault block in IF1 also waits, and IF0 issues
nothing, while the block directly ahead of it in FTQ order is a micro-op
cache block in IF2, whatever the delivery stage does in that cycle. Read in that cycle, it would reach IF2 while the stage holds the
block handed over ahead of it and fail there. The IF2 block must still be in
the fetch buffer with its epoch and without the failure flag, and its FTQ
successor is found by comparing bits 3:0 of the two pointers (epoch and
slot), which step by one across the FTQ wrap because the depth is a
multiple of 16. A compare of the slot alone would also match a block three
entries younger after the issue order goes back. Every operand is a
register (``if1_behind_uc`` of ``hf_fetch_track``). In the next cycle the
IF2 block is in the stage and the IF1 block is the block right after the
head, so it waits under the wait flag as above and reads in the release
cycle. A block behind a micro-op cache block that IF2 held behind a waiting
head therefore reads one cycle after that head's release, in the cycle the
handed-over block can be written.

In E the block behind a loop-buffer block in IF2 reads at once when the
write queue's forecast (``take_open``, Build E document, Decode, Write
queue) says that the loop-buffer block can leave the delivery stage in its
first cycle and the output queue is empty. ``if1_behind_uc`` of
``hf_fetch_track`` holds it for one cycle otherwise. Behind a record that
ends with the first half of a 32-bit instruction (``uc_cmp_dangle``, a
register of the loop buffer) the block must also hold its own final
prediction, because the stage passes such a record on only with the final
prediction of the block after it. ``if1_behind_dangle`` of
``hf_fetch_track`` marks that case, and ``hf_fetch_issue`` holds the block
while its final flag (``if1_final``) is low. The flag is loaded at the issue
from ``fq_final`` or ``fq_in_f2`` of the FTQ head, is set by an override
that names the IF1 block, and is cleared for a block issued from the fetch
buffer and for a replay.

A block that reads at once is in IF2 right after the stage's block in that
block's first stage cycle, and it is delivered into the output queue when
the stage's ``pop_known`` is high: the block leaves unless a redirect or a
fence drops it. ``pop_known`` is formed from registers and the straddle
wait of predecode, without the F2 inputs or the drop broadcast. For a block
that keeps a straddle at its end it also needs the final prediction of the
next block held in the stage (``next_valid_reg``) and the straddle checks
against that prediction. F2 writes that prediction only once until a
redirect drops the block. The fetch buffer then releases both blocks in the
cycle (``pop_second``), and the block delivered behind the stage's block
takes its skip from the stage's straddle record in predecode. When the
stage's block stays although the forecast was high (F2 did not write the
prediction in the hand-over cycle after all), the icache block fails in IF2
and is issued again, and it then waits in IF1 under the wait flag as the
block right after the head.

An icache block looks up the ITLB and loads the answer registers in its
first IF1 cycle that is not a reread. A lookup flag then keeps ``lk_valid``
and ``lk_load`` low for it while it stays in IF1, so a hold, an install or a
reread repeats at most the icache read. A walk report (``wk_done``) acts on
the block while it is in IF1:

=====================  =====================  ===========================================
Answer held            Report                 Effect
=====================  =====================  ===========================================
``lk_wait`` on tag t   Tag t with a fault     The block becomes a fault block with the
                                              report's cause
``lk_wait`` on tag t   Tag t without a fault  The lookup flag clears and the block looks
                       (fill or stale walk)   up again in the next cycle
Retry                  Any tag                The lookup flag clears and the block looks
                                              up again in the next cycle
``lk_hit``             Any tag                None
=====================  =====================  ===========================================

In a cycle with such a report the block stays in IF1, also in a release
cycle, so that it never leaves a report behind, and it leaves a cycle later
at the earliest. A page whose walk faults is therefore walked once for the
block that waits on it. A later block of the same page walks it again,
because a fault installs nothing in the ITLB.

A redirect or a fence that drops the held block kills it in IF1, and the
next block issued clears the lookup flag. A redirect that keeps the block
(an F2 override of it) changes neither its window nor its translation, so
it keeps its answer. An install into its line, a wrong way and a miss are
found by the compare after the release, as for any block. When the head
leaves in the release cycle, the released block is the head of the fetch
buffer in IF2 and is delivered from there. When the head stays although its
flag was low (it waits for the next block's prediction of a straddle), the
released block fails behind it and is issued again. When the head fails,
the released block passes IF2 as a probe and is issued again in its turn.

=========================  ===================  ==================================================
Register                   Module               Content
=========================  ===================  ==================================================
``if1_looked_reg``         ``hf_fetch_issue``   The answer registers hold the lookup of the IF1
                                                block
``if1_after_head_reg``     ``hf_fetch_buffer``  The block that IF1 holds is right after the head
                                                of the fetch buffer
=========================  ===================  ==================================================

The hold checker (``dv/fetch/hf_hold_checker.sv``, in the fetch unit tests
and every top-level run) works from the loads of the IF1 registers and the
ITLB and walker ports. It asserts that a demand read is compared in the next
cycle (``a_read_leaves_if1``), that an IF1 block looks up again only after a
walk report (``a_lookup_once``), that a block whose page faulted while it was
in IF1 starts no walk of that page (``a_no_walk_after_fault``), and that no
block leaves IF1 waiting on a tag whose report came while it was there
(``a_report_not_left``). From the FTQ pointers of IF1 and IF2 it asserts
that an icache or fault block never leaves IF1 while its FTQ predecessor is
a micro-op cache block in IF2 (``a_behind_uc_waits``, P only), and that such a
block stays in IF1 with the stage's wait low only behind that predecessor or
for an install, a reread or a walk report (``a_hold_has_cause``). The cover
``c_behind_uc_hold`` counts the holds behind a micro-op cache block in IF2.

In E the conversion checker (``dv/fetch/hf_convert_checker.sv``) asserts
that a conversion comes with a drop broadcast that keeps or drops its block
(``a_override_is_broadcast``), that the converted block looks up the ITLB
and leaves IF1 as an icache block (``a_named_reads_icache``,
``a_named_not_lb_at_if2``), that it is never read from the loop buffer or
handed to the delivery stage (``a_converted_no_record_read``,
``a_converted_not_taken``), and that an armed supply takes the FTQ head only
when it is final or an F2 head that hits or starts at record ``e``
(``a_head_final_or_f2_hit``). A block issued on trial that the override
keeps is the broadcast's named block, stays a loop-buffer block and holds
the FTQ for the cycle (``a_kept_trial_is_broadcast``,
``a_kept_trial_stays_lb``, ``a_no_take_on_keep``), and one that is not kept
is checked as a converted block. A lookup with ``uc_lk_rejoin`` and an
issue takes place only in the cycle of an override with ``ovr_shape`` that
is the broadcast and keeps its block, when the named block went through the
icache at its last issue in IF1, and it is the lookup of the pointer after
that block (``a_rejoin_after_override``). The covers ``c_rejoin`` and
``c_rejoin_hit`` count such lookups and those of them that hit, and
``make test-fetch-lb-e`` fails when there are none.

Decode
------

``hf_uopc`` takes blocks from predecode into the instruction buffer
(``hf_uopc_ibuf``), aligns them to eight decoder lanes in D0, decodes them in
D1 (``hf_uopc_decode``, one per lane) and writes the micro-ops into the
micro-op queue (``hf_uopc_queue``), which rename reads.

Predecode record
~~~~~~~~~~~~~~~~

Predecode passes every block from a record register (``pd_*``), loaded at
the end of the block's IF3 cycle. The record holds the block's pointer and
address, the instruction starts and the rank of every parcel among the
starts below it (``pd_rank``), the instruction words, faults and causes,
``pd_tval_next``, the straddle-taken flag and the final end and direction.
It loads when it is empty or when the instruction buffer takes its block in
the same cycle (``pd_valid`` and ``pd_ready``), and never while a redirect
holds predecode or ``fence_hold`` is asserted. A dangling block waits in the
straddle hold register as before, and its stitched block loads the record in
the stitch cycle. ``busy`` is asserted while either register holds a block,
so the delivery stage also waits for a block in the record.

A redirect clears the record's valid bit when it drops the record's pointer,
and ``fence_hold`` clears it. A record loaded in a redirect cycle was spared
by that redirect, because predecode loads nothing while a redirect holds it,
and it stays (checker ``a_kept_load``).

Instruction buffer
~~~~~~~~~~~~~~~~~~

The buffer holds three blocks, kept contiguous from a head pointer, and the
predecode record counts as the block after the youngest entry, so the two
hold four blocks. ``pd_ready`` is asserted while fewer than three entries
are valid. D0 reads the record as an entry written at the previous edge:

=================  ==================  ==================
Valid entries      D0 head block       D0 next block
=================  ==================  ==================
0                  Record              None
1                  Entry               Record
2 or 3             Entry               Entry
=================  ==================  ==================

When the buffer takes the record, the entry written at the edge holds the
record's block minus the instructions that D0 issued from it in that cycle,
and stays invalid when D0 issued all of them. The record therefore loads in
exactly the cycles in which a four-entry buffer written at IF3 would have
been written, and D0 sees the same two blocks in every cycle.

==================  ========================================================
Register            Content, per entry
==================  ========================================================
valid               Block present
rem                 Starts of the instructions not yet issued, up to the
                    final end
rank                Rank of each parcel among the block's starts
total, issued       Instructions up to the final end, and those issued
end, taken          Final end and direction
straddle taken      A 32-bit instruction at parcel 15 is the taken exit that
                    the next block predicts at its parcel 0
insn, fault, cause  Parcels and fault state as predecode passed them
==================  ========================================================

The ranks come from the record (``pd_rank``) and the total is the rank at
``pd_end`` plus its start bit, so an entry is written with them and D0 forms
no prefix count of its own. In D0
the head block is offered all eight lanes and the block after it the lanes
that the head leaves free, when the head finishes in the cycle. A remaining
parcel of the head goes to the lane given by its rank less the head's issued
count, and one of the next block to that lane plus the head's remaining
count, so D0 places instructions by a compare and needs no prefix count.
A block that does not fit issues its first instructions and keeps the rest.
A lane is marked as the predicted exit when its block is taken, the lane
holds no fault and its instruction ends at the final end, or when it is a
32-bit instruction at parcel 15 with the straddle flag. D0 issues only when
the queue can take a full group behind the one in D1, and its inputs are
registers of the buffer, the predecode record and the queue's registered
count.

The selected lanes are registered at the end of D0 (the D1 lane registers,
in the buffer). The lane data loads whenever D0 selects a lane and the queue
has room, and the redirect reaches only the valid bits. A redirect clears the
valid bit of every entry and every lane whose pointer it drops, including the
entry written in that cycle, and changes nothing else. Lanes issued from a
dropped block in the redirect cycle therefore reach the D1 registers
invalid. A redirect that keeps and names the head block of D0 holds issue
for that cycle (checker ``a_named_record_held`` when the head is the
record).

Micro-op queue
~~~~~~~~~~~~~~

The queue holds 32 micro-ops in 16 banks of two rows, each entry with a valid
bit. Up to 16 micro-ops are written in a cycle: input lane ``i`` passes a
rotator to bank ``(tail + i) mod 16`` and is written by that bank's row
enable, where the tail is the head plus the number of valid entries. D1
lanes are written by their valid bits alone, and the entries written in a
redirect cycle are compared with the redirect by the pointer they are
written with. Rename reads up to eight entries from the head through a
second rotator, and a group that rename has not taken is shown again
unchanged. The count that D0 and the delivery stage use for room is
registered without the redirect's clears, so it can be high for one cycle
after a drop.

``dec_delivered`` to ``hf_ctl`` counts the D1 micro-ops that reached the
queue and is registered, so it counts one cycle after D1.

Micro-op cache
--------------

The micro-op cache is part of ``hf_uopc``. ``hf_uopc_cache`` holds the
arrays, ``hf_uopc_fill`` collects decoded blocks, and ``hf_uopc_deliver`` is
the delivery stage that writes hits into the micro-op queue.

Organisation
~~~~~~~~~~~~

There are 32 sets of 6 ways. The set of a block is formed from its start
address by the rule of the Interface document (Micro-op cache), in the
function of ``rtl/include/hf_uc_set.vh``. The IF0 lookup, the fill request
and the read port (the IF1 block and a held IF2 block) use the same
function. The tag state of each way is kept in flops: a
valid bit, a 20-bit partial tag, the block's start and end parcels, a pair
flag, a tail flag, a jump flag and the way of its partner. The jump flag is
set when the line's last instruction is its first ``JAL`` or ``CALL`` and
ends inside the window. The partial tag is
``VA[29:10] ^ VA[47:30] ^ {ASID, priv, mode}``, with the ASID and mode taken
as zero without translation. The partial tag leaves out ``VA[9:5]``,
because the set and the start parcel of a line determine those bits. The
partial tags take 3,840 bits.

Each way's data is a 32 x 784-bit ``hf_ram_1r1w``, so a fill never waits for
a read. A data line holds the full tag (``VA[47:5]``, ASID, privilege and
mode), the start parcel, a part bit (first or second way of a block), a pair
bit, a valid mask and eight micro-op slots, followed by the block facts:
end parcel, a skip flag (the first micro-op starts one parcel after the block
start), a dangle flag (the last instruction is a 32-bit instruction in parcel
15), a 16-bit mask of the parcels at which a control transfer ends, and the
end of the first ``JAL`` or ``CALL``. A slot is 85 bits: the micro-op
without its ``pc``, ``ftq`` and ``pred_taken`` fields, and its window parcel.
Those three fields are rebuilt on delivery.

Lookup and delivery
~~~~~~~~~~~~~~~~~~~

IF0 compares the partial tag, the start parcel and ``end >= FTQ end`` of the
six head ways of the set, and a way with its jump flag set matches any FTQ
end. A way filled at parcel 0 with its skip flag set
also matches a block that starts at parcel 1, because its micro-ops begin
there. This serves a redirect to the instruction after a straddle from the
line that sequential fetch filled. A hit that the fetch buffer has not marked as
uncacheable, on a block without a fetch fault, issues into IF1 as a micro-op
cache block. IF1 reads the head way and, for a two-way block, its partner,
with the read enable of no other way. IF2 compares the full tag, start and
part bits of both lines. A mismatch (a partial-tag alias or a line replaced
since the lookup) marks the fetch-buffer entry uncacheable and the block is
issued again through the icache. A fill never writes a way and set that IF1
reads in its write cycle (see Fill below), so every read returns a whole
line.

The set function is one XOR level on set bits 2:0. In IF0 it follows the
selection between the fetch buffer and the FTQ head, so it is in series on
the paths from that selection, the redirect drop of a buffered block
included, through the lookup into ``uc_lk_hit``. The read port forms it
from the IF1 and IF2 address registers ahead of the hold selection, and the
fill from its request register.

The delivery stage holds the head block of the fetch buffer, which is not
popped until the stage writes the queue. In E the block leaves the stage
into a write queue instead, and the stage waits only as described in the
Build E document (Decode, Write queue), so the drain and room rules below
are those of P. The stage keeps the block's final end,
direction, target and exit kind in registers, loaded in the take cycle from
F2 when F2 writes the block in that cycle and otherwise from the FTQ entry read at the
taken pointer (``ue_*``), and later from F2 when it writes the block. It
delivers when the block is final, no fence is present, no redirect drops the
block, the instruction buffer, predecode and the fetch output queue were
empty in the cycle before, and the queue has room for the whole line. D0 then
issued nothing in the cycle before, so the D1 lanes are empty when the stage
writes, and the stage can write in the cycle after D1's last write. The room
flag is registered from the count at the end of the cycle before: the queue
count of that cycle, plus the micro-ops that the stage or D1 wrote into the
queue in it, less those rename took from it in it. D1 lanes that a redirect
drops are counted as well. Two flags are formed ahead from the queue count and the
group the queue shows to rename, one with the group taken and one without,
and ``m_uop_ready`` selects between them at the flop. While the stage holds a block,
fetch passes no older block to the output queue, so the decoders only drain
and their state of the cycle before is safe to use. The skip expectation of
the block is registered at take, from ``head_skip`` of fetch or, when the
block before leaves the stage in the take cycle, from the stage's own
straddle record. A block whose F2 write comes while it waits is therefore
delivered one cycle after that write, and a block behind icache blocks in the
cycle after D1's last write. It writes up to 16 micro-ops into the queue
in one cycle and, one cycle later, the first two control transfers into the
FTQ through the predecode write-back port. IF2 adds the exit targets for the
end that fetch saw and for the first two control transfers of the line, which
are the only exits F2 can predict for the block, and the delivery stage
compares the final target of a direct exit with the one for the final end. A
taken final end at none of them fails the check. So does a taken final exit
whose instruction in the line has another return-stack operation than the
final exit kind, and a straddling transfer kept at the line's end whose
operation differs from that of the next block's final exit at parcel 0. A
failed check marks the entry uncacheable and the fetch buffer issues the
block again from IF0. A copy of the block issued before the failure is not
taken into the stage again.

While the delivery stage holds the head, the next block may only follow it
into the stage in the cycle the head leaves, so a sequence of hits delivers
one block per cycle. A block behind a head that waits is issued again,
except in the case below.

When the stage holds a block that cannot leave in the cycle, known from its
registers at the start of the cycle (the room flag is low, predecode, the
instruction buffer or the fetch output queue held a block in the cycle
before, or the block's final prediction is not yet written), a micro-op cache block right behind the head in IF2 is held there
instead of failing. A block issued again from IF0 would leave the stage
empty for two cycles after the head leaves. The hold flag is the stage's
wait flag, a function of those registers, and the IF2 registers that mark a
micro-op cache block right behind the head. Under it IF2 keeps its
registers, IF1 keeps its block, IF0 issues no block (also when a redirect
kills the IF1 block in that cycle, which keeps the redirect off the flag's
path), and the micro-op cache
read port reads the data ways of the IF2 block again, from copies of its way
fields that IF2 keeps, so that its compare is repeated in the next cycle. An
icache block in IF1 waits without a read (section Fetch pipeline, Blocks
held behind a waiting head). The late redirect only decides whether the
IF2 and IF1 blocks are kept. The held block is then taken into the stage in
the cycle the head leaves, as before. A loop-buffer block of E is held the
same way and reads its record again.

======  ===========================  ==========================  =============  ==============
Cycle   Delivery stage               IF2                         IF1 (cached)   IF1 (icache)
======  ===========================  ==========================  =============  ==============
w       Head waits (wait flag)       Next block held, its ways   Block held     Block held
                                     read again
w+1     Head written, next block     Compare repeated, next      Reads          Waits
        taken                        block handed over
w+2     Next block written           Block from IF1 compared     Next block     Reads
w+3                                                                             Compared, head
                                                                                of the buffer
======  ===========================  ==========================  =============  ==============

The IF1 column applies to the block behind the held one, a micro-op cache
block or an icache (or fault) block. The icache block reads in w+2 when the
handed-over block is written then, and otherwise waits under the wait flag.

While the room flag stays low (rename does not take), the hold repeats with
one data read per cycle, which the failure and issue it replaces also made.
The hold ends without a hand-over in these cases:

* A redirect or a fence drops the IF2 block: it is not kept, as without
  the hold, and a block in IF1 that the redirect drops is killed there.
* The head fails its checks in the held cycle: the stage is empty in the
  next cycle, the held block is no longer behind a held head, and the fetch
  buffer issues again from the head, as after every failure.
* The head waits for the next block's prediction of a straddle: the block
  behind it fails and is issued again, as before, because F2 can write that
  prediction in the same cycle and let the head leave.
* A fill writes the held block's set and way in the cycle of the second
  read: its compare fails and it is issued again through the icache, as for
  any such read.

An icache block right behind a micro-op cache head waits in IF1 while the
head waits and reads in the release cycle, and one right behind a micro-op
cache block in IF2 waits until that block has been handed over (section
Fetch pipeline, Blocks held behind a waiting head). Either one reaches IF2
after the block ahead has left the stage and is delivered from there, so it
fails behind the stage only when the head stays with its wait flag low.

Lines that end at a jump
~~~~~~~~~~~~~~~~~~~~~~~~

A block start without a BTB entry is predicted to the end of its window.
When its code holds a ``JAL`` or ``CALL`` before that end, predecode ends
the block at the jump, and the line filled from it ends there too. Such a
line holds every micro-op up to the jump and the immediate of its target,
so the delivery stage delivers it and raises the early redirect itself.

IF2 adds the target of the slot that ends at the line's end in place of the
one for the end fetch saw, when the line ends at a jump before that end.
The delivery stage cuts the line at its jump when the jump ends before the
final end, or at the final end with the block predicted not taken, which is
the rule predecode applies to its first direct jump before the exit. A cut
line needs the jump's target, from that IF2 sum or from one of the line's
first two transfers, and the skip and forbid checks of its start. The
other checks concern the final prediction, which the redirect replaces,
and do not apply. Otherwise the block fails as described above.

The micro-ops up to the jump are written into the queue, the jump's with
``pred_taken`` set. In the next cycle flops of the stage present an early
redirect naming the block, with the jump's end, taken, its target and its
kind, together with the usual write-back of the block's first two
transfers. hf_bpu handles it as one from predecode. ``hf_ifu`` merges the
two sources with a multiplexer selected by the delivery stage's valid flop,
as it merges the two write-back ports. The two are never valid in one
cycle. Each raises its early redirect with its write-back, predecode in the
cycle after it takes a block from the fetch output queue and the stage in
the cycle after its write, and the stage writes only when the output queue,
predecode and the instruction buffer were empty in the cycle before. The
checker ``a_one_position_writer`` keeps the two write-backs apart.
A block behind the delivered one may enter the stage in the delivery cycle
and is dropped by the broadcast before it can be written.

==========  ===================================================================
Cycle       Backend redirect to a start whose line ends at a ``JAL`` at parcel J
==========  ===================================================================
0           Backend redirect arrives and is registered
1           F0 allocates N to the end of its window; IF0 lookup hits through
            the jump flag
2           IF1 data read; F0 allocates N+1
3           IF2 full tag check and jump target; F2 writes N (end 15, not taken)
4           Delivery stage cuts the line at J and writes the queue
5           N's first micro-op at rename; early redirect names N (end J, taken,
            jump target) and drops N+1
6           Target block allocated at F0
10          Target block's first micro-op at rename on a micro-op cache hit
==========  ===================================================================

A 32-bit ``JAL`` or ``CALL`` that straddles into the next window is not cut
this way, because the redirect would name the next block, which predecode
may take in the same cycle with its old prediction. Such a line still fails
unless the next block ends at parcel 0 taken.

Straddles
~~~~~~~~~

``hf_fetch`` keeps the last delivered block: its path, its dangle flag and its
window. The dangle flag comes from the micro-op cache only, and only when the
block's final end is its last parcel, so the block runs into the next window.
A block that starts at parcel 0 of the following window expects skip when the
previous block came from the micro-op cache with its dangle flag set. The
delivery stage requires the line's skip flag to equal that expectation, and an
icache block with the expectation is passed to predecode with ``fp_skip``,
which starts the boundary chain at parcel 1. When the previous block went
through the icache, predecode knows whether it holds a straddle. The delivery
stage fails while predecode waits for a straddle and the fetch output queue is
empty, so the block goes through the icache and is stitched there. Blocks
leave fetch in FTQ order and the stage holds the fetch head, so with the queue
empty the held block is the one before the stage's block and needs its
window. A straddle that predecode holds while a window is still queued
belongs to an older block and is completed by that window. The stage then
keeps its block and delivers it once predecode and the decoders have
drained, which is the normal case of a loop body whose last block starts
with the second half of a 32-bit instruction. The record is cleared when a
redirect discards the last block. The fetch buffer keeps the record and forms the
skip expectation of the next head block one cycle ahead, from the record and
the head as they stand after the cycle, so ``uc_head_skip`` and ``fp_skip``
leave a flop.

To avoid that failure, IF0 does not send a block that starts at parcel 0 of
its window to the micro-op cache when the block issued before it went through
the icache, is not taken and ends at its last parcel. Such a predecessor can
end with a first half, and the failed attempt would cost a redirect to a
32-bit instruction at the last parcel four cycles. In P the condition is
cleared by a redirect. In E it is cleared only by a redirect that drops the
block issued last, and an override of an issued block that went through the
icache (or that the override converts) sets it from that block's final end
and direction, also for a block issued in the override's cycle. In both
builds it is cleared when a failed head block makes the fetch buffer issue
from the head again, where the delivery-stage check alone applies. A way
replay that sends the head back to IF1 sets it from the head block instead.
A block that hit in the micro-op cache lookup and was sent through the icache
by this rule does not set the condition, so the blocks behind it can take the
micro-op cache again.

The delivery stage keeps a record of its own when it delivers a block whose
final end is parcel 15 and whose line ends with a first half: the FTQ
pointer of the next block and the kind and target of the straddling
transfer, taken from its micro-op slot. Predecode starts a block at parcel 0
one parcel in when its pointer matches the record, and reports the transfer
as its first at parcel 0. The delivery stage expects a skip line for that
pointer and writes the transfer as the first slot of the block's write-back.
In the cycle after the earlier block is delivered, the transfer alone is
also written into the next block's FTQ entry (``sw_valid``). The record is
cleared by a fence, by the next delivery, by a redirect that discards the
next block and when the next block reaches the predecode record register
(``pd_valid`` with its pointer). A next block fetched through the icache
therefore takes the record with it, and a later block that is given the same
FTQ pointer does not match it.

A block that keeps the first half waits in the delivery stage until the next
FTQ entry is allocated and final (``un_final`` at take, or F2). The next
block's end, direction and target are registered like the block's own, and
are also taken from F2 in the cycle it writes them, because after a backend
redirect to such a block that is the delivery cycle (cycle 4). This path from
the F2 inputs to the queue write is the one timing exception of
``hf_uopc_deliver``. A redirect that drops the next block clears its
register. The delivery checks then include the next block's parcel 0: a
taken end there needs a control transfer with the predicted target, and a
``JAL`` or ``CALL`` needs a taken end there. The micro-op's ``pred_taken`` is
set when the next block ends at parcel 0 taken.

Fill
~~~~

Two collectors take the decoded lanes of D1, which ``hf_uopc_fill`` first
registers at the end of D1 (D2) together with a flag per lane for a redirect
of the D1 cycle that names its block. A D1 group holds at most two blocks,
the rest of one block and the start of the next. The instruction
buffer marks the last lane of each block and gives each lane its block's
start parcel. A block that finds no free collector, contains a fault
micro-op, or is named or discarded by a redirect while collected is not
filled. Lanes of other blocks are collected in a redirect cycle too, because
they still reach the queue. A finished collector sends its block in the next
cycle, one per cycle. The cache registers the request and writes the line in
the cycle after it (the write cycle), so a redirect, fence or invalidate in
either cycle cancels the fill. A collector whose block ends without a marked last lane (its
end was cut after it was issued) is freed when the next block starts.

The collectors, the waiting empty block below and the fill request follow
the redirect broadcast of ``hf_bpu`` (``rd_*``), not the drop broadcast that
fetch and decode use. A backend redirect reaches them in the cycle after its
arrival, with the pointer of the block it rewrites after the straddle
conversion, and the redirect of the arrival cycle does not act on them. The
D1 lanes of the arrival cycle are dropped by the drop broadcast, so a block
cut there has no last lane and is never sent. A mispredict keeps the fill of the block it names and of every older block,
because their decoded micro-ops stay valid. This keeps, in particular, the
block that holds the first half of a mispredicted straddling transfer,
which the backend resolves as soon as that micro-op reaches rename. Every
other redirect cancels the fill of the block it names as well as of the
blocks it discards. A fill written in the arrival cycle of a backend
redirect that discards its block stays, which costs a line and nothing
else, because a line holds only what decode produced from its window.

A block that holds no micro-op, the block after a straddling transfer that
starts at parcel 0 and ends there, reaches no collector. ``hf_uopc`` takes it
from the predecode record in the cycle the instruction buffer accepts the
record: ``pd_start[0]`` and ``pd_end`` are zero, the block starts at parcel 0
and no parcel of its record has a fetch fault. It is not taken while
``fence_hold`` is asserted or when the drop broadcast of that cycle names or
discards it. The block waits in a register of ``hf_uopc_fill`` for a cycle in
which no collector sends a block, and another such block that arrives while
it waits is not filled. The register is cleared by ``fence_hold``, an
invalidate and a redirect that names or discards the block, with the same
exception for a mispredict that names it. Its line has the skip flag, start
and end parcel 0, an empty valid mask and no transfer, dangle or jump flag.
It is looked up like any other skip line, so it hits only with an end of 0
and is delivered only behind a block delivered from the micro-op cache with
the first half of the straddle. The delivery stage takes it for one cycle,
writes no micro-op, and its write-back reports the straddling transfer at
parcel 0 from the stage's straddle record. With such a line a loop whose back
edge straddles a window end leaves no block to the icache path in its
iterations.

A fill is dropped when its set holds a line of the same block (same partial
tag and start) with the same skip flag that ends at or beyond the fill's
end or has its jump flag set. That line already serves every lookup the fill
would serve, and rewriting it would fail the reads of a loop that runs from
it. A block of another window or context whose partial tag and start alias
those of a held line is dropped in the same way, and its lookups fail the
full-tag compare and go through the icache until the held line is replaced.

Otherwise the victim is chosen in the set of the block: lines of the same
block are replaced first, then invalid ways, then the way of a round-robin
pointer that advances on every fill that evicted a valid line. A two-way
block takes two ways. Evicting one way of a pair invalidates its partner,
and a fill invalidates every line of its own block in the set, both ways of
a two-way line included, whichever ways it writes.

The data macros leave a read undefined when its row is written in the same
cycle, so the ways that IF1 reads in the fill's set are never free, and a
line of the same block in such a way is only invalidated. A fill whose
round-robin victim is being read (for a two-way block, either of the two
ways it may evict) is dropped and advances the pointer. This check uses the
pointer rather than the victim choice, which comes late in the cycle, so it
may drop a two-way block whose second way would have been free.

``fence_hold`` clears the D2 lanes, the collectors, the waiting empty
block, a registered fill request and the delivery stage, and the invalidate
cycle clears every valid bit and the same registers, so nothing decoded
before a fence is filled after it.

The bound checker ``dv/uopc/hf_uopc_cache_checker.sv`` (``a_pair_linked``)
asserts in every cycle that each valid line of a two-way block has a valid
partner in its set with the other part bit that links back to it, and that
a valid one-way line is a head. It runs in ``make test-uopc``,
``make test-uopc-p``, ``make test-dec`` and every top-level test of build P.
It also counts the fills that replace a two-way line of their own block
from another head way, which ``uc_overlap_pair`` requires (Top-level test
programs document).

Power
~~~~~

A micro-op cache block in IF1 reads only its own data ways. The icache read
request (``rd_valid``) and the ITLB lookup (``lk_valid``) stay low, and the
ITLB answer registers do not load for it (``lk_load`` low). The block never enters the
fetch output queue, so predecode, the instruction buffer and the D1
registers see no valid input and hold. A bound checker
(``dv/dec/hf_uc_power_checker.sv``, in every top-level test) asserts that no
icache or ITLB request is made while IF1 holds a micro-op cache block, and
that no icache request, predecode acceptance, instruction buffer write or D1
lane load carries the FTQ pointer of a block in the delivery stage or
delivered from it, until the pointer is reallocated or discarded.

Every data register of the fetch-side units loads only when a block moves
into it. Fetch-buffer status, wait tag, cause, way and the uncacheable flag
load on allocation, on an IF2 result, on a wake-up or on a micro-op cache
failure. The instruction buffer loads a block's end only with the block.
The event counters load only when they count.

Events
~~~~~~

``hf_fetch`` registers its events, so each reaches ``hf_ctl`` one cycle after
the cycle it describes.

=================  ==========================================================
Event              Raised
=================  ==========================================================
HF_EVF_BLOCK       A block is dequeued from the FTQ
HF_EVF_IC_ACCESS   A demand icache read is performed (replays included)
HF_EVF_IC_MISS     A demand miss allocates a miss buffer
HF_EVF_WAY1        An icache read of one data way, or a reread
HF_EVF_WAY4        An icache read of four data ways
HF_EVF_TLB_MISS    A walk is started
HF_EVF_WAY_REPLAY  IF2 found the line in a way that was not read
HF_EVF_UC_MISS     A block is delivered through the icache while the micro-op
                   cache is enabled
HF_EVF_PF_ISSUE    ``ev_pf_issue`` of the icache
HF_EVF_PF_USED     ``ev_pf_used`` of the icache
HF_EVF_PF_EVICT    ``ev_pf_evict`` of the icache
HF_EVF_PF_DROP     ``ev_pf_drop`` of the icache
HF_EVF_MISS_STALL  The head of the fetch buffer waits for a refill
=================  ==========================================================

Prefetch
--------

The FTQ keeps a prefetch pointer besides its fetch pointer, which names
the block offered to prefetch. At the end of every cycle the next offer is
formed from the registered pointers. Its base is the prefetch pointer,
raised to the fetch pointer when fetch has passed it and lowered to the
enqueue pointer when a redirect has pulled that back. The offer is the base
block, or the block after it when ``hf_prefetch`` (``pf_ready``) or fetch
takes the base block in this cycle. It is registered with ``pf_valid`` and
presented in the next cycle (``pf_valid``, ``pf_start_pc``). It is valid
while it lies before the enqueue pointer, or is allocated in this cycle,
and fewer than ``HF_PF_DIST`` (16) blocks after the next fetch pointer. A
block is therefore offered to prefetch one cycle after its allocation at
the earliest.

A redirect of any kind, and the arrival of a backend redirect, clears the
registered ``pf_valid``, so no block is offered in the cycle after it. The
pointers rewound by the redirect are then registered, and the next offer
is formed from them, so prefetch resumes two cycles after a redirect
broadcast. A redirect of the presenting cycle can make the offered block
stale, and ``hf_prefetch`` drops a block taken in that cycle. A backend
redirect rewinds the queue one cycle after its arrival, and its arrival
clears the offer for that cycle too.

``hf_prefetch`` holds one block taken from the FTQ and probes it in two
stages. It takes the next block when it holds none, when the held block is
skipped and in the P2 cycle of the held block, so ``pf_ready`` depends on
its own flops alone. A probe in cycle t+1 of a block taken in cycle t is
followed by the next take in t+2 and the next probe in t+3, one probe every
two cycles.

========  ====================================================================
Stage     Work
========  ====================================================================
P1        ITLB lookup of the block (``lk_valid`` low, ``lk_load`` high) and
          tag read of its set, when the tag port is free and the icache
          reports ``pf_room``
P2        The ITLB answer registers give the translation. When the block is
          translated, tag compare in the icache with ``lk_ppn``, and a miss
          allocates a prefetch buffer (see Miss buffers)
========  ====================================================================

A block whose line is the line of the last block probed or skipped is
skipped without a read, so a line is never probed twice in a row. When the
ITLB does not translate the block, because the page is not in the ITLB or
the entry faults, the block is parked in P2 and no compare follows. A block
taken in that cycle is dropped without a probe, which loses one prefetch
and keeps the parked block. A ``wk_done`` in the P2 cycle wins over the
park, because the walk it reports may have filled the page after the P1
lookup, and the block is tried again. A parked block waits until a walk
response (``wk_done``) or a redirect, and is then tried again. Prefetch
therefore never goes past the first page that the ITLB cannot translate,
never starts a walk and never reports a fault.

A redirect of any kind, ``fence_hold`` or a clear CTRL[2] empties the held
block and cancels a probe in P2, and a block taken while any of them lasts
is dropped. The last probed line is kept across them.

``hf_prefetch`` requests the tag read from its flops alone (a held block of
a new line that is not parked and not in its P2 cycle), and ``hf_fetch``
enables the read when the request meets ``pf_room``. The probe is counted,
and compared in P2, only when the port was free and prefetch was not stopped
in that cycle. A read made in a cycle that stops prefetch therefore reads
the tags and loads the ITLB answer registers, and its line becomes the last
line probed when P2 finds it translated, but no compare follows.
``hf_prefetch`` drives only the P2 flop (``cmp_probe``), and ``hf_fetch``
forms the icache's compare valid from it, the ITLB answer (a hit without a
fault) and the stop of the compare cycle, so ``hf_prefetch`` drives its
outputs from flops and the answer and the stop only clear valid bits.

