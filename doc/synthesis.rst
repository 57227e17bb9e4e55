Synthesis
=========

``hf_ifu`` is synthesized with OpenROAD-flow-scripts on the ASAP7 PDK
(7.5-track RVT cells) for one clock of 400 MHz (2,500 ps), and the netlist is
then timed at two corners with OpenSTA. Arrays above 4,096 bits are built from
the ASAP7 fakeram and fakeregfile macros. Placement and routing are not part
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
11 minutes on ``hf_tage`` alone. The ASAP7 adder map is not used. The file list can be replaced on the command line through
``VERILOG_FILES`` when a unit must be synthesized apart from a file that does
not yet compile.

Macros
------

The RAM wrappers map an array onto macros when it holds more than 4,096 bits.
The flow refuses any other memory above that size.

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
violation. The table gives the last run of ``make synth``. It was stopped
after 40 minutes, before five of the nine designs had a result.

===========  =======  ======  ========  =======  ========  =======  ==========================
Design       Cells    Macros  WC setup  WC hold  BC setup  BC hold  Status
===========  =======  ======  ========  =======  ========  =======  ==========================
hf_ifu                                                              Refused by the memory check
hf_bpu                                                              ABC not finished in 20 min
hf_tage      168,691  16      660.4     43.9     1,062.1   4.2      Met
hf_ghist     59,661   7       -697.4    31.8     -89.6     13.1     Setup violated
hf_ftq                                                              Refused by the memory check
hf_fetch                                                            Not finished
hf_pdec                                                             Not run
hf_uopc                                                             Not run
hf_ctl                                                              Not run
===========  =======  ======  ========  =======  ========  =======  ==========================

The total negative setup slack of ``hf_ghist`` is -99,469 ps at WC and
-4,013 ps at BC.

The flow refuses ``hf_ifu`` and ``hf_ftq`` because two flop arrays exceed
4,096 bits without going through a RAM wrapper:

============================================  ======================  =====
Array                                         Shape                   Bits
============================================  ======================  =====
``pd_target_reg`` (``hf_ftq``)                48 entries x 96 bits    4,608
``mem`` (``hf_uopc_queue`` in ``hf_uopc``)    32 entries x 137 bits   4,384
============================================  ======================  =====

The flow's message quotes the limit (``Synthesized memory size 4096 exceeds
SYNTH_MEMORY_MAX_BITS``) and its table lists the first array as 64 x 96,
because Yosys rounds the depth up to a power of two. Each array must be split
below 4,096 bits or moved into a RAM wrapper before the two designs can be
synthesized.

Worst paths
-----------

The worst setup paths at WC, with their start and end points:

===========  ========  =================  ======================================================
Design       Slack/ps  Startpoint         Endpoint
===========  ========  =================  ======================================================
hf_ghist     -697.4    ``rec_valid``      ``it_fold_idx[0]`` (output)
hf_ghist     -694.3    ``rec_valid``      ``fold_tag2[13]`` (output)
hf_ghist     -693.9    ``rec_valid``      ``it_fold_tag2[0]`` (output)
hf_tage      660.4     ``upd_taken[0]``   ``g_table[0].u_table.stale_high_reg[223]``
hf_tage      660.4     ``upd_taken[0]``   ``g_table[0].u_table.stale_high_reg[224]``
hf_tage      660.4     ``upd_taken[0]``   ``g_table[0].u_table.stale_high_reg[225]``
===========  ========  =================  ======================================================

In ``hf_ghist`` the recovery input ``rec_valid`` reaches the folded-history
outputs through about 25 cells (1,147 ps at WC), against the 450 ps that an
input-to-output path has. The folded histories must be computed from flops,
not from the recovery inputs in the same cycle. The ``hf_tage`` paths go
from the update inputs to the ``stale_high_reg`` flops and meet timing.

The worst hold slack of ``hf_tage`` at BC (4.2 ps) is a flop driving a
``fakeram7_256x34`` data input directly. The fakeram models need 50 ps of
hold, so these paths need hold buffers after clock-tree synthesis.

Limitations
-----------

The timing run sees pin capacitances only. No wire load or parasitic
estimate is applied, so the slack figures are optimistic by the wire delay of
the placed design, and the hold figures assume an ideal clock. Placement and
routing (``make pnr``) are not run by ``make synth``. A full run takes more
than 40 minutes, most of it in ABC mapping ``hf_bpu``.
