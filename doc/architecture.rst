Husum-IFU microarchitecture
===========================

Husum-IFU is the instruction-fetch front end of an RV64GC core. A prediction
pipeline writes fetch blocks into a fetch target queue (FTQ). A fetch
pipeline takes blocks from the FTQ, translates them, reads them from the
instruction cache, predecodes and decodes them, and hands up to eight
micro-ops per cycle to rename in program order. The backend returns
redirects and block commits, and the predictors train from the FTQ after
commit. Everything runs on one clock at 400 MHz with one synchronous reset.

The port-level behaviour is specified in the interface specification
(``doc/interface.rst``). This document describes how the units implement it.

Units
-----

=============  ==============================================================
Unit           Contents
=============  ==============================================================
hf_ifu         Top level of build P
hf_bpu         Prediction pipeline F0 to F2, next-address selection, override,
               redirect arbitration and repair, initialization sweep and
               predictor flush; instantiates the predictors below
hf_ubtb        64-entry fully associative micro-BTB in flops
hf_btb         4,096-entry, 4-way BTB with partial tags and two slots an entry
hf_tage        8K-entry bimodal base and eight tagged tables
hf_ghist       1,024-bit circular global history, path history, speculative and
               commit folded histories, 48-entry checkpoint store
hf_ras         32-entry committed return stack with a speculative overlay
hf_ftq         48-entry FTQ with enqueue, fetch, prefetch, commit and train
               pointers and the prediction metadata store
hf_fetch       Fetch pipeline IF0 to IF2; instantiates hf_itlb, hf_icache and
               hf_prefetch
hf_prefetch    Fetch-directed prefetch probes of blocks ahead of fetch
hf_itlb        48-entry fully associative ITLB, Sv39 and Sv48
hf_icache      64 KiB, 4-way VIPT instruction cache with pseudo-LRU replacement
               and an AXI4 read master; eight miss buffers in hf_icache_mshr
hf_pdec        Predecode (IF3): parcel boundaries, straddle stitching, early
               redirect, branch write-back to the FTQ
hf_uopc        Instruction buffer, eight decoders and the micro-op queue
hf_ctl         APB registers, event counters, fence sequencing
hf_ram_sp,     RAM wrappers: single-port and one-read-one-write
hf_ram_1r1w
=============  ==============================================================

Prediction pipeline
-------------------

========  ====================================================================
Stage     Work
========  ====================================================================
F0        Micro-BTB lookup and next-address select in one cycle; FTQ
          allocation; history update with the micro-BTB's bits; array
          addresses for the BTB and the tagged and bimodal tables
F1        Array reads; write-queue forwarding
F2        Tag compares, provider and alternate, final block prediction, RAS,
          FTQ write of the prediction and its metadata, override decision
========  ====================================================================

A micro-BTB hit sustains one block per cycle. When F2 disagrees with F0 on the
end, direction, target or history bits, the override is registered and
broadcast in the next cycle as a redirect that keeps the F2 block. The blocks
allocated in the two cycles after it are discarded and the new block is
allocated in the broadcast cycle, so a taken branch known only to the main BTB
costs two bubbles. The micro-BTB is written at F2 on an override or when the
kinds of branch in the block change, so that F0 shifts the same history bits
as F2 whenever the two agree.

A block that the micro-BTB marks as free of conditional branches reads no
bimodal or tagged table.

Redirects
---------

hf_bpu arbitrates three redirect sources in one cycle: the backend, predecode
and the F2 override, in that order. All three come from flops, so the
arbitration and the broadcast to the FTQ, fetch, predecode and decode happen
in the cycle the redirect is presented. The broadcast carries the FTQ pointer
of the block it names, whether that block is kept and rewritten, and whether
the fetch and decode stages must drop what they hold of it. Stages compare
their blocks' pointers with the named pointer, using the wrap bit, and drop
every younger block.

After a backend or predecode redirect the first block is allocated and
handed to fetch in the next cycle from the micro-BTB, which needs no history.
Its table reads start one cycle later, when hf_ghist has read the block's
checkpoint and shifted in the corrected bits. The history bits of a repaired
block are computed from the branch slots that F2 recorded in its FTQ entry.
The return stack restores its checkpoint in the redirect cycle.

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
transfers of each block into its FTQ entry, and training merges them with the
slots of the entry read at prediction that lie outside the block, so blocks
that start or end inside one window keep each other's branches. An entry that
would not change is not rewritten, which keeps the BTB write queue free for
prediction reads in tight loops.

The tagged tables are single-port arrays in two banks with short write queues.
Prediction reads have priority and forward from queued writes, so reads and
updates never collide and an update is visible one cycle after it is
accepted. Updates are computed from the values read at prediction and carried
in the FTQ metadata, so training needs no read. Usefulness decay clears one bit
plane of every table in one cycle through per-row stale flags.

Fetch pipeline
--------------

========  ====================================================================
Stage     Work
========  ====================================================================
IF0       FTQ head (with a bypass from allocation), ITLB lookup, icache tag and
          data addresses; one data way when a way is predicted
IF1       Array reads
IF2       Physical tag compare, way-mispredict replay, miss handling, faults
IF3       Predecode, straddle stitching, early redirect, FTQ write-back
D0, D1    Final-end gating, alignment of up to eight instructions, decode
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
A wrong way costs one replay cycle. The rules are given in the fetch units
section (``doc/fetch_units.rst``).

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
