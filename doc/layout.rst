Layout
======

The units of both builds are placed and routed with OpenROAD-flow-scripts on
the ASAP7 PDK, from the configuration ``syn/config.mk`` and the constraints
``syn/constraints.sdc`` that synthesis uses. Every layout is a unit run, so
the unit budget of the constraints applies, with separate maximum and
minimum delays on every port, at the clock of 2,500 ps. A layout passes when
every stage of the flow completes, every net is routed, the detailed router
leaves no violation and no setup or hold slack is negative at the WC or BC
corner after routing, with the parasitics that the flow extracts.

Whole ``hf_ifu`` (862,001 cells in P) and the larger units are far past the
40,000 cells that a layout on this machine handles, so each build is laid
out module by module. A module past that size is laid out at the reduced
sizes of ``HF_LAYOUT_REDUCED``, or as its child modules when no depth or
entry count brings it down.

Running the flow
----------------

``make pnr`` runs every layout of the list ``PNR_LAYOUTS``, two at a time
(``PNR_JOBS``) on four cores each (``PNR_CORES``), and then the gate-level
checks of ``PNR_GATE_CHECKS`` (``gate-reset`` and ``gate-top``), which read
the netlists of ``make synth``. A failed layout does not stop the others. The
target writes ``build/pnr/summary.txt``, one row for each layout and check,
and fails when any row is missing or misses. ``make pnr-<layout>`` runs one
layout (``make pnr-p-hf_ctl``).

A layout is named after its build and module. ``p`` and ``e`` lay out the
module at full size from ``rtl/hf_ifu_p.f`` or ``rtl/hf_ifu_e.f``, and
``pr`` and ``er`` do so at the reduced sizes. Each layout runs the whole
flow, from a clean synthesis to the final report, under its own flow variant,
and is stopped after ``PNR_TIMEOUT`` (4 hours).

=================================================  ===================================
File                                               Contents
=================================================  ===================================
``build/pnr/summary.txt``                          One row per layout and check
``build/pnr/<layout>.log``                         Flow output of the layout
``build/pnr/<layout>.time``                        Wall time and peak memory of the
                                                   flow (``/usr/bin/time -v``)
``build/pnr/results/asap7/<module>/<layout>/``     ``6_final.odb``, ``6_final.gds``,
                                                   ``6_final.spef`` and the databases of
                                                   every stage
``build/pnr/reports/asap7/<module>/<layout>/``     The flow's reports, ``5_route_drc.rpt``
                                                   and ``hf_pnr_timing.rpt`` (worst paths
                                                   per corner after routing)
=================================================  ===================================

=======================  ==========================================================
File                     Use
=======================  ==========================================================
``syn/config.mk``        Flow settings, shared with synthesis
``syn/constraints.sdc``  Clock and boundary constraints, shared with synthesis
``syn/pnr.mk``           The ``pnr`` targets, included by the top Makefile
``syn/pnr_check.tcl``    Check of the final database, run in OpenROAD
``syn/pnr_row.py``       Summary row from the check and the run's time
=======================  ==========================================================

Flow settings
-------------

The layout settings are the same for every layout. Synthesis is the flow's
own step with the settings of the Synthesis document, so a full-size layout
starts from the netlist of ``make synth-<module>``.

======================  ===========  ==================================================
Setting                 Value        Reason
======================  ===========  ==================================================
``CORE_UTILIZATION``    40 %         Room for the buffers and sizing of timing repair
``PLACE_DENSITY``       0.60         The platform's value
``MACRO_PLACE_HALO``    2 um         Keeps the rows beside a macro usable
``NUM_CORES``           4            Two layouts share the machine
Pin placement           The flow's   Pins follow the placement of their cells
======================  ===========  ==================================================

The flow runs its normal repair steps: electrical repair and setup repair at
the floorplan, repair after placement, setup and hold repair after clock-tree
synthesis and after global routing, and antenna repair. No slack margin,
skip switch or repair limit is set.

Layouts
-------

Modules whose sources use no size that differs between the builds
(``hf_ras``, ``hf_itlb``, ``hf_prefetch``, ``hf_bpu_sweep``,
``hf_tage_bim``, ``hf_tage_select`` and ``hf_uopc_decode``) are laid out once,
from the file list of P. A module laid out alone takes the default values of
its parameters, so ``hf_tage_table`` and ``hf_tage_train`` are laid out with
the geometry of the first tagged table. The cell counts are those of the
synthesis of each layout.

The list ``PNR_LAYOUTS`` holds 28 layouts of P and 21 of E. Every unit of
the architecture is in one or more of them, and every module of both file lists
except the eight in Modules not laid out has its own logic in at least one.

==================================  ==============================================
Unit                                Layouts (P, then E)
==================================  ==============================================
``hf_ctl``                          ``p-hf_ctl``, ``e-hf_ctl``
``hf_ubtb``                         ``p-hf_ubtb``, ``e-hf_ubtb``
``hf_btb``                          ``p-hf_btb``, ``e-hf_btb``
``hf_tage``                         ``p-hf_tage_table``, ``p-hf_tage_train``,
                                    ``p-hf_tage_loop``, ``p-hf_tage_sc``,
                                    ``p-hf_tage_bim``, ``p-hf_tage_select`` and
                                    ``e-`` layouts of the first four
``hf_ghist``                        ``pr-hf_ghist``, ``e-hf_ghist``
``hf_ittage``                       ``p-hf_ittage`` (P only)
``hf_ras``                          ``p-hf_ras``
``hf_bpu`` (F0, redirect, sweep)    ``p-hf_bpu_f0``, ``p-hf_bpu_redirect``,
                                    ``p-hf_bpu_sweep``, ``e-hf_bpu_f0``,
                                    ``e-hf_bpu_redirect``
``hf_ftq``                          ``pr-hf_ftq``, ``er-hf_ftq``
``hf_itlb``                         ``p-hf_itlb``
``hf_icache``                       ``p-hf_icache``, ``e-hf_icache``
``hf_fetch`` (issue, track,         ``p-hf_fetch_issue``, ``p-hf_fetch_track``,
prefetch)                           ``p-hf_prefetch``, ``e-hf_fetch_issue``,
                                    ``e-hf_fetch_track``
``hf_pdec``                         ``p-hf_pdec``, ``e-hf_pdec``
``hf_uopc``                         ``p-hf_uopc_decode``, ``p-hf_uopc_ibuf``,
                                    ``p-hf_uopc_queue``, ``pr-hf_uopc_cache``,
                                    ``p-hf_uopc_fill``, ``p-hf_uopc_deliver``,
                                    ``e-hf_uopc_ibuf``, ``e-hf_uopc_queue``,
                                    ``e-hf_uopc_write_queue``, ``e-hf_uopc_deliver``
``hf_lbuf`` (E)                     ``e-hf_lbuf_capture_lanes``,
                                    ``e-hf_lbuf_capture_rules``
==================================  ==============================================

Four full-size layouts of P are past 40,000 cells because their size comes
from datapath widths that no depth reduces: ``hf_icache`` (64,198 cells in
``make synth-units SYN_UNITS="hf_itlb hf_icache hf_pdec"``), ``hf_uopc_fill``
(63,935), ``hf_uopc_queue`` (60,451) and ``hf_btb``, whose set index is a
fixed bit range. They are listed at full size.

Reduced sizes
-------------

``HF_LAYOUT_REDUCED`` selects the reduced sizes in the last section of
``rtl/include/hf_defs.vh``. Only ``make pnr`` sets it, never ``make synth``
or a simulation. It shrinks depths and entry counts only. Pointer and index
widths keep their full-size values where they are carried in the micro-op
format or at a port, so the FTQ pointer stays 7 bits wide for 16 entries.

=========================  =========  =======
Size                       Full       Reduced
=========================  =========  =======
FTQ entries, history and   48         16
checkpoint entries
Micro-BTB entries          64         16
Return stack entries       32         8
Loop predictor entries     32         8
Micro-op cache sets        32         8
Loop buffer micro-ops (E)  48         24
=========================  =========  =======

Other sizes are fixed by the RTL at their full values. The BTB set index,
the corrector and ITTAGE folds, the bimodal sweep, the miss buffer and ITLB
entry indices and the micro-op queue banks are built from constant bit
ranges, so these arrays keep their full size in every layout.

With the define set, both builds pass slang with ``-Wextra -Werror`` and the
Yosys read of ``syn/elab.tcl`` without flattening (no latch, and ``check
-assert`` passes). Verilator ``-Wall`` reports only warnings of the 7-bit
FTQ pointers on 16 entries (``WIDTHTRUNC`` on a 6-bit index into 16 rows, and
``UNUSEDSIGNAL`` on index bits 5 and 4) and, in E, the unused top bit of
the first-position field of a loop-buffer record.

Modules not laid out
--------------------

The modules below contain their children, and even at the reduced sizes they
are several times the 40,000 cells of a layout on this machine. Their own
logic, outside the child instances, is therefore in no layout. Laying it out
needs the flow's hierarchical mode, with each child built first as a macro
with abstract views, which the project does not set up.

===================  ====================================================
Module               Children laid out
===================  ====================================================
``hf_ifu``           Every unit
``hf_bpu``           ``hf_ubtb``, ``hf_ghist``, ``hf_ras``, F0, redirect,
                     sweep, and the children of ``hf_bpu_pred``
``hf_bpu_pred``      The children of ``hf_tage``, ``hf_btb``, ``hf_ittage``
``hf_tage``          Tables, training, loop predictor, corrector, bimodal
                     and select
``hf_fetch``         ``hf_itlb``, ``hf_icache``, ``hf_prefetch``,
                     ``hf_fetch_issue``, ``hf_fetch_track``
``hf_uopc``          Its decode, buffer, queue, cache, fill, delivery and
                     write-queue modules
``hf_lbuf`` (E)      ``hf_lbuf_capture_lanes``, ``hf_lbuf_capture_rules``
``hf_lbuf_capture``  ``hf_lbuf_capture_lanes``, ``hf_lbuf_capture_rules``
===================  ====================================================

In the hierarchical synthesis of ``hf_ifu`` of build E (the flow's
``synth_stat.txt`` of ``make synth-e-hf_ifu``) the own logic of ``hf_lbuf``
is 47,101 cells and that of ``hf_lbuf_capture`` 6,493, and the others are
below 5,000 cells each (``hf_tage`` 4,825, ``hf_bpu_pred`` 4,280,
``hf_ifu`` 2,410, ``hf_uopc`` 1,841).

Checks
------

``syn/pnr_check.tcl`` loads the final database with the flow's own loading
script, reads the parasitics of ``6_final.spef``, propagates the clock and
reports the following. ``syn/pnr_row.py`` adds the run's wall time and peak
memory and the verdict. A row is written only when the flow finished every
stage within its time limit and the check ran to its end, so a crashed
stage, a time-out or a missing report leaves the layout without a row, and
``make pnr`` reports it as failed with the first error of its log.

===============================  ==================================================  ==========
Check                            Source                                              Pass
===============================  ==================================================  ==========
Every stage completes            Exit status of the flow and its time limit          0
Routed nets                      Signal and clock nets of two or more pins without   0
                                 wires, and OpenROAD's ``design_is_routed``
Detailed-route violations        ``violation type`` entries of ``5_route_drc.rpt``   0
Setup and hold at WC and BC      Worst slack of ``find_timing_paths`` per corner,    >= 0 ps
                                 propagated clock, extracted parasitics
Gate-level checks                Exit status of ``make gate-reset`` and              0
                                 ``make gate-top``
===============================  ==================================================  ==========

Results
-------

The layouts below were run with ``make pnr-<layout>`` on commits 67cd7a6 and ab43c41,
whose RTL is that of main 8f99ea3, with two layouts at a time beside other
jobs on the same eight cores. The other layouts of the list were not run,
so ``make pnr`` has not been run as a whole and is not known to pass. Slack
is in ps after routing, with the flow's extracted parasitics.

======================  ======  ======  =======  =======  ======  ======  ======  ======  =====  ==========
Layout                  Cells   Macros  Die um   Minutes  WC      WC      BC      BC      DRC    Verdict
                                                          setup   hold    setup   hold
======================  ======  ======  =======  =======  ======  ======  ======  ======  =====  ==========
``p-hf_ctl``            18,073  0       75 x 75  92       +237.6  +82.9   +429.3  +32.7   0      met
``p-hf_bpu_f0``         3,048   0       26 x 26  48       -804.2  +3.2    -575.9  +7.6    0      missed
``e-hf_bpu_f0``         2,976   0       26 x 26  12       -804.3  +4.6    -576.5  +9.4    0      missed
``p-hf_bpu_redirect``   2,957   0       26 x 26  12       -728.5  +6.1    -538.7  +10.6   0      missed
``e-hf_fetch_issue``    5,344   0       35 x 35  17       -583.0  +2.7    -274.6  +5.9    0      missed
``p-hf_prefetch``       792     0       16 x 16  4        -104.6  +8.2    -51.3   +12.6   0      missed
``p-hf_tage_select``    149     0       6 x 6    3        -304.1  +96.1   -139.4  +51.1   0      missed
``p-hf_tage_table``     6,327   4       72 x 72  48       +22.4   +33.8   +197.9  +3.3    0      met
``pr-hf_ftq``           48,370  16               105 (1)                                         missed (2)
``p-hf_itlb``           31,055  0                125 (1)                                         missed (2)
======================  ======  ======  =======  =======  ======  ======  ======  ======  =====  ==========

(1) Stopped by hand in the setup repair after clock-tree synthesis, to free
the machine for other layouts. The cell count is that of the layout's
synthesis.

(2) From the reports of the stages that ran, see below. Neither has a row,
so ``make pnr`` would count both as failed.

The runs that finished routed every net with no detailed-route violation. The peak memory of a run was 6.0 GB
(``p-hf_ctl``), 3.6 GB (``p-hf_bpu_f0``), 1.1 GB (``pr-hf_ftq``, before
routing) and 0.9 GB (``p-hf_itlb``, before routing).

``p-hf_tage_table`` passes every check, with its
worst setup path from a macro output to ``rd_row``. The other four missed
layouts miss on paths from a unit input to a unit output: ``satp`` to
``issue_rec`` (F0), ``be_rd_offset`` to ``rec_ptr`` (redirect),
``issue_ptr`` to ``uc_lk_issue`` (IF0 issue), ``hit`` to ``alt_pred`` (the
combinational select of ``hf_tage``) and ``lk_fault`` to ``cmp_valid``
(prefetch). The last path is gone on main since the compare valid is formed
in ``hf_fetch``, and ``p-hf_prefetch`` was not run again. No layout was run
on the restaged RTL of the Synthesis document's section "Units alone on main
8f99ea3 and after restaging".

``p-hf_ctl`` passes every check. Its worst setup path runs from the fence
state register to ``ic_nofill_all``, an output with the unit budget of
625 ps. Its detailed routing took 37 minutes of the 92 and left 2,832
violations after the first pass and none after the last.

``p-hf_bpu_f0`` misses setup at both corners on a path from the input
``satp`` to the output ``issue_rec``. The input arrives at 1,000 ps as a
backend port and the output must settle by 625 ps under the unit budget, so
the path fails whatever its logic. The miss is in the RTL, which forms the
invalid-address flag of the issued block record (``bad_f0``) from the
translation mode of ``satp`` in the same cycle.
Hold is met.

``p-hf_itlb`` misses setup. After detailed placement its worst setup slack
at WC was -226.8 ps (total -740,591 ps), from ``satp`` into the address-space
register ``space_last_reg``. The repair after clock-tree synthesis brought
the total to -1,856 ps in 2 hours but left the worst path at -222.2 ps, and
the run was then stopped. Without placement, ``make synth-hf_itlb``
met the budget (+116.8 ps at WC on commit 8f99ea3, as the README gives). The
cause of the loss in layout was not traced.

``pr-hf_ftq`` misses setup. It was stopped in the setup repair after clock-tree
synthesis, so it has no row. After detailed placement its worst setup
slack at WC was -920.9 ps (total -319,113 ps), on a path from the input
``rd_ptr`` through the read of the redirected entry to the output
``fq_target``, a path from a unit input to a unit output, which the timing
budget does not allow. The repair after clock-tree synthesis had reached
-894.3 ps when it was stopped.
