Synthesis
=========

``hf_ifu`` is synthesized with OpenROAD-flow-scripts on the ASAP7 PDK
(7.5-track RVT cells) for one clock of 400 MHz (2,500 ps), and the netlist is
then timed at two corners with OpenSTA. Arrays of 4,096 bits and more are built
from the ASAP7 fakeram and fakeregfile macros. Placement and routing are not part
of this step.

Running the flow
----------------

``make synth`` synthesizes ``hf_ifu`` and each of the units ``hf_bpu``,
``hf_tage``, ``hf_ghist``, ``hf_ftq``, ``hf_fetch``, ``hf_pdec``, ``hf_uopc``
and ``hf_ctl`` on its own, two runs at a time, from the same configuration
and constraints. A single design is run with ``make synth-<design>``. Each
run starts from a clean synthesis, so a change to an included header is never
missed. The target fails when any design does not synthesize, when its timing
run cannot complete, or when any setup or hold slack is negative at either
corner.

Every output is written below ``build/syn``:

=============================================  ==========================================
File                                           Contents
=============================================  ==========================================
``summary.txt``                                One row per design, see Results
``<design>.log``                               Flow output of the design's run
``results/asap7/<design>/base/1_2_yosys.v``    Synthesized netlist
``reports/asap7/<design>/base/``               ``synth_stat.txt`` (cells by type),
                                               ``hf_timing.rpt`` (worst paths per
                                               corner and check)
=============================================  ==========================================

The flow reads the following files:

=======================  ==========================================================
File                     Use
=======================  ==========================================================
``syn/config.mk``        Flow settings, RTL file list, macros and corners
``syn/constraints.sdc``  Clock and boundary constraints
``syn/timing.tcl``       Timing run on the synthesized netlist, both corners
``syn/synth.mk``         The ``synth`` targets, included by the top Makefile
=======================  ==========================================================

The RTL is the file list ``rtl/hf_ifu_p.f`` plus the macro tiling modules
``rtl/ram/hf_ram_sp_asap7.v`` and ``rtl/ram/hf_ram_1r1w_asap7.v``, read by
the slang front end with ``HF_ASAP7_MACROS`` defined. Yosys runs without its
internal ABC pass (``-noabc``), so that the flow's own ABC mapping against
the WC library is the only technology mapping. That mapping uses the flow's
single-pass script (``ABC_AREA``) because the multi-pass speed script took
11 minutes on ``hf_tage`` alone. Synthesis is hierarchical
(``SYNTH_HIERARCHICAL``): modules above the platform's keep size of 1,000
gate equivalents are mapped by ABC one at a time, because ABC on the
flattened ``hf_ifu`` (430,050 generic gates) ran for almost two hours without
finishing. The ASAP7 adder map is not used. The file list can be replaced on the command line through
``VERILOG_FILES`` when a unit must be synthesized apart from a file that does
not yet compile.

Macros
------

The RAM wrappers map an array onto macros when it holds 4,096 bits or more,
and keep smaller arrays in flops. The flow refuses any other memory above
4,096 bits. The bimodal banks (1,024 rows of 4 bits each) sit exactly at the
limit and are built from two ``fakeram_512x8`` macros each, half of whose
width is unused, rather than from 4,096 flops and a 1,024-to-1 read
multiplexer per bit.

======================  ==========  ==============================
Macro                   Words x     Used by
                        bits
======================  ==========  ==============================
``fakeram7_256x256``    256 x 256   ``hf_ram_sp``
``fakeram_256x128``     256 x 128   ``hf_ram_sp``
``fakeram_256x64``      256 x 64    ``hf_ram_sp``
``fakeram7_256x34``     256 x 34    ``hf_ram_sp``
``fakeram7_256x32``     256 x 32    ``hf_ram_sp``
``fakeram7_2048x39``    2048 x 39   ``hf_ram_sp``
``fakeram7_64x256``     64 x 256    ``hf_ram_sp``
``fakeram_512x8``       512 x 8     ``hf_ram_sp`` (depth above 256, width up to 8)
``fakeregfile_64x64``   64 x 64     ``hf_ram_1r1w``
``fakeregfile_128x64``  128 x 64    ``hf_ram_1r1w``
======================  ==========  ==============================

Corners
-------

Synthesis maps against the WC library. Timing is reported at both corners.

======  =======  =======  ===========  ================================
Corner  Library  Supply   Temperature  Checks reported
======  =======  =======  ===========  ================================
WC      SS       0.63 V   100 C        Setup (sign-off), hold
BC      FF       0.77 V   25 C         Hold (sign-off), setup
======  =======  =======  ===========  ================================

The macros have one Liberty view each (typical, 0.7 V, 25 C), so the same
macro timing is used at both corners.

Constraints
-----------

==============================  ========  =====================================================
Constraint                      Value     Reason
==============================  ========  =====================================================
Clock ``clk`` period            2,500 ps  400 MHz target of the interface specification
Clock uncertainty, setup        50 ps     Skew and jitter estimate before a clock tree exists
Clock uncertainty, hold         10 ps     Same, for the hold check
Input delay, maximum            1,000 ps  The driving block uses 40 % of the cycle
Output delay, maximum           1,000 ps  The receiving block uses 40 % of the cycle
Input delay, minimum            30 ps     A neighbouring flop with no logic after it (FF
                                          clock-to-output of ``DFFHQNx1`` is about 34 ps)
Output delay, minimum           -10 ps    The receiving flop needs up to 10 ps of hold time
Input drive                     BUFx2     Typical boundary driver
Output load                     4 fF      About four buffer inputs
==============================  ========  =====================================================

A path from an input straight to an output therefore has 500 ps less the
setup uncertainty. ``rst_n`` is synchronous and is timed like any other
input. There are no false paths and no multicycle paths.

Results
-------

``make synth`` writes one row per design to ``build/syn/summary.txt``: the
cell count, the macro count, then the worst slack and the total negative
slack in ps for setup and hold at WC and at BC. A negative figure is a
violation.

No run of the whole design has completed. ``make synth-hf_ifu`` with flat
synthesis reached ABC mapping after 14 minutes, passed the memory check (no
flop array above 4,096 bits remains outside the RAM wrappers) and was stopped
after 100 minutes in ABC. The hierarchical run that replaced it was still
mapping modules when this page was last updated, so there are no cell counts,
macro counts or slacks for ``hf_ifu`` yet. The unit results of earlier runs
were measured on RTL that has changed since (the bimodal arrays, the
usefulness flags, the history taps and the split prediction pipeline) and are
no longer quoted.

Arrays kept in flops
--------------------

The usefulness decay keeps two stale flags per row of every tagged table (one
per bit plane, 1,024 flops a table, 8,192 in all). A decay sets one plane's
flag in every row in one cycle, and a row's flags clear when the row is
written to the array. Every row can be in one of three states (written since
the last decay, written between the last two decays, older), so two bits of
state per row are needed, and a single-port macro cannot set a bit in every
row in one cycle. Keeping the state in the array rows would need a sweep that
rewrites every row after a decay, and that sweep competes with prediction
reads, so the decay would no longer take effect in one cycle. The flags
therefore stay in flops, arranged per bank: a one-hot decode of the written
row clears them, the sweep's initialization writes clear them (so they need
no reset), and the read takes one flag per plane through a 256-to-1
multiplexer.

The BTB valid bits (1,024 sets of 4 ways, 4,096 flops) sit exactly at the flop
limit and are read through a 1,024-to-1 multiplexer per way. They could move
into the BTB entries, written to zero by the sweep, if the write queue is
emptied at the start of a sweep; this has not been done.

Array enables
-------------

Every array is enabled only in a cycle that reads or writes it:

========================  ==================================================
Array                     Enabled by
========================  ==================================================
Micro-BTB match           A lookup (``lk_valid``); without one the match
                          vector and the read multiplexer stay at zero
BTB ways                  A read enables the four ways of its bank, a queued
                          write the one way it writes
Bimodal and tagged banks  A read, a sweep write or the drain of a queued
                          write
Icache tag and data       A fetch read (one data way when a way is
                          predicted) or a refill install
========================  ==================================================

Pipeline and queue registers load only for a valid access: the F1 forwarding
registers of the BTB and the TAGE banks load only when the read hits a queued
write, and a write-queue entry loads only when a write moves into it or a
decay clears it. These rules are checked by the bound assertions of
``dv/ram/hf_array_power_checker.sv`` in ``make test-bpu``,
``make test-tage-table`` and ``make test-top``.

``make test-top`` counts the read enables at every RAM wrapper instance
(``dv/top/hf_power_mon.sv``) and prints the reads per block of each structure
over the machine-mode program runs. Predictor arrays are counted per
predicted block (FTQ allocation), icache and micro-op cache arrays per
fetched block. The last run, over 23 machine-mode programs, gave:

==========================  ==============  ===============================
Structure                   Reads a block   Note
==========================  ==============  ===============================
Micro-BTB lookups           1.081           Per predicted block
BTB ways                    3.999           Four ways per read
Bimodal                     0.851
Each tagged table           0.851           Skipped for blocks free of
                                            conditional branches
Each corrector table        0.851           Read with the tagged tables
Each ITTAGE table           0.284           Skipped for blocks free of
                                            indirect jumps
Icache tag ways             0.732           Per fetched block
Icache data ways            0.190           Per fetched block
Micro-op cache data         1.169           Per fetched block
==========================  ==============  ===============================

Limitations
-----------

The timing run sees pin capacitances only. No wire load or parasitic
estimate is applied, so the slack figures are optimistic by the wire delay of
the placed design, and the hold figures assume an ideal clock. Placement and
routing (``make pnr``) are not run by ``make synth``. A full run takes more
than two hours on a shared machine, most of it in ABC.
