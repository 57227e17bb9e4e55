Synthesis
=========

``hf_ifu`` is synthesized with OpenROAD-flow-scripts on the ASAP7 PDK
(7.5-track RVT cells) for one clock of 400 MHz (2,500 ps), and the netlist is
then timed at two corners with OpenSTA. Arrays above a size limit are built
from the ASAP7 fakeram and fakeregfile macros. Placement and routing are not
part of this step.

Running the flow
----------------

``make synth`` synthesizes ``hf_ifu`` and each of the units ``hf_bpu``,
``hf_tage``, ``hf_ghist``, ``hf_ftq``, ``hf_fetch``, ``hf_pdec``, ``hf_uopc``
and ``hf_ctl`` on its own, two runs at a time, from the same configuration
and constraints. The unit list is the make variable ``SYN_UNITS``.
``make synth-units`` runs the units without ``hf_ifu`` and writes the same
summary, so ``make synth-units SYN_UNITS="hf_itlb hf_icache"`` times any
set of modules as units. A single module of the file list is run with
``make synth-<module>`` (``make synth-hf_uopc_cache``), whether or not it is
in the list. Each run starts from a clean synthesis, so a change to an
included header is never missed. The target fails when any design does not synthesize, when its timing
run cannot complete, or when any setup or hold slack is negative at either
corner.

Every output is written below ``build/syn``:

=============================================  ==========================================
File                                           Contents
=============================================  ==========================================
``summary.txt``                                One row per design, see Results
``<design>.log``                               Flow output of the design's run
``results/asap7/<design>/base/1_2_yosys.v``    Synthesized netlist
``reports/asap7/<design>/base/``               ``synth_stat.txt`` (cells by module and
                                               type), ``hf_timing.rpt`` (worst paths
                                               per corner and check), ``hf_units.txt``
                                               (worst setup slack and failing endpoints
                                               per unit instance)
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
the WC library is the only technology mapping. ``ABC_AREA`` selects the
flow's ``scripts/abc_area.script`` (``strash``, ``dch``, ``map -B 0.9``,
then ``topo``, ``stime -c``, ``buffer -c``, ``upsize -c`` and ``dnsize -c``)
instead of ``scripts/abc_speed.script``, because the speed script took
11 minutes on ``hf_tage`` alone and did not finish ``hf_bpu`` in 15. The
layout flow reads the same ``syn/config.mk``, so the figure of record comes
from the mapping that placement and routing will start from. The ASAP7 adder
map is not used.

Synthesis is hierarchical (``SYNTH_HIERARCHICAL``): every module above the
platform's keep size of 1,000 gate equivalents keeps its own netlist and is
mapped by ABC on its own, and the rest is flattened into its parent. ABC on
the flattened ``hf_ifu`` (430,050 generic gates) ran for almost two hours
without finishing, while the hierarchical run completes in about 75
minutes. Its Yosys step peaked at 18.3 GB in run 7 and 17.2 GB in run 8, so it needs a machine
with that much free memory; two earlier starts of run 7 were stopped by the
kernel's out-of-memory handler while other builds ran. ``make synth-hf_ifu`` on main 2b5f5a2 spent its time as follows:

==================================  =======  ===================================
Step                                Minutes  Largest parts
==================================  =======  ===================================
slang front end, coarse synthesis   22
ABC mapping, 140 modules            52       ``hf_ubtb`` 8, ``hf_uopc_cache`` 6,
                                             ``hf_tage_loop`` 4, ``hf_ghist`` 4,
                                             ``hf_ftq`` 3.5, ``hf_btb`` 4
Netlist and database                1
Timing run                          5        ``check_setup`` 3
==================================  =======  ===================================

The timing run first applies the flow's electrical repair (``repair_design``)
for slew and capacitance limits, as the flow does before placement. On the
unplaced netlist it only resizes gates and inserts no buffers, so a net that
drives many pins is timed unbuffered (section Electrical repair below). On
``hf_ifu`` it resizes about 260 gates and takes 6.5 minutes. The netlist is
not written back. No setup repair (``repair_timing``) is run, so the slacks
are those of the RTL structure with ABC's area mapping.

Macros
------

The single-port wrapper ``hf_ram_sp`` maps an array onto macros when it holds
4,096 bits or more. The one-read-one-write wrapper ``hf_ram_1r1w`` does so
from 2,048 bits, because a flop array with a separate read and write port
costs about 5.6 cells a bit: each of the four 128 x 24 corrector tables was
17,178 cells in flops and is one ``fakeregfile_128x64`` now. Smaller arrays
stay in flops. The flow refuses any other memory above 4,096 bits.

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

Every predictor array that training writes uses ``hf_ram_1r1w``, which
tiles these arrays from ``fakeregfile_128x64`` in 128-row groups, padded to
a multiple of 64 bits. A read enables one 128-row
group. The bimodal banks (1,024 rows of 4 bits each) use 4 of the 64 bits
and take 8 macros each. Packing 16 rows into a word would need a write mask
and would make a read of another row of the written word undefined.

========================  =====================  ==========  ==========
Array                     Rows x bits            Macros P    Macros E
========================  =====================  ==========  ==========
BTB ways                  4 x 1,024 x 140 (137)  96          96
Tagged tables             512 x 26 to 36         32          8
                          (256 x 26 to 32)
Bimodal banks             4 x 1,024 x 4          32          32
ITTAGE tables             5 x 256 x 59           10          none
Corrector tables          4 x 128 x 24           4           4
========================  =====================  ==========  ==========

Build E's figures are in parentheses where they differ.

The flop models used in simulation behave as the macros do where the macros
leave a result undefined after a write. A one-read-one-write wrapper returns
X for a read of the row written in the same cycle, and a single-port wrapper
returns X after a write. The checker ``dv/ram/hf_ram_rdw_checker.sv`` is
bound to every wrapper user that can meet these cases (the FTQ metadata, the
history checkpoints, the corrector tables, the micro-op cache data, the
icache arrays, the BTB ways and the tagged, bimodal and ITTAGE tables) and
fails a run in which the user takes such data, so no design path relies on
an order of read and write inside an array.

The macro models also leave the read data undefined after a cycle in which
the macro is not enabled, where the flop models keep it. For the icache
arrays the checker treats such an idle cycle as it treats a write
(``a_idle_lost``), because the fetch pipeline compares their outputs only in
the cycle after a read or a reread. It does not check idle cycles for the
other users.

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
Clock uncertainty, setup        250 ps    50 ps of skew and jitter before a clock tree exists,
                                          and 200 ps standing in for the wire delay that
                                          synthesis does not see, until layout measures it
Clock uncertainty, hold         10 ps     Skew estimate for the hold check
Input delay, maximum            1,000 ps  ``hf_ifu``: the driving block uses 40 % of the cycle
Output delay, maximum           1,000 ps  ``hf_ifu``: the receiving block uses 40 % of the cycle
Input delay, maximum, unit      625 ps    Timing budget of the architecture; 1,000 ps on ports
                                          from the backend and the bus masters (``be_*``,
                                          ``s_*``, ``m_axi_*``, ``priv``, ``satp``) and on the
                                          drop broadcast of ``hf_fetch``, ``hf_pdec``,
                                          ``hf_uopc``, ``hf_uopc_ibuf``, ``hf_uopc_deliver``,
                                          ``hf_uopc_write_queue``, ``hf_uopc_queue``,
                                          ``hf_lbuf`` and ``hf_lbuf_capture``
                                          (``rd_valid``, ``rd_all``, ``rd_keep``,
                                          ``rd_flush_self``), which carries the backend
                                          redirect
Input delay, ``cmp_tag`` of     110 ps    Timing exception of the microarchitecture (Timing
``hf_icache`` alone                       budget): driven by the answer register of
                                          ``hf_itlb`` with no logic between, whose output
                                          settles at 108.7 ps at WC in ``make synth-hf_itlb``
Input delay, ``uc_wait`` of     150 ps    Timing exception of the microarchitecture (Timing
``hf_fetch`` alone                        budget): two gates after registers of
                                          ``hf_uopc_deliver``
Input delay, ``uc_supply``      110 ps    Timing exception of the microarchitecture (Timing
and ``fq_final`` of                       budget): driven by registers of ``hf_lbuf`` and
``hf_fetch`` alone                        ``hf_ftq`` with no logic between; the figure of
                                          ``cmp_tag`` is used, not a measurement
Input delay, ``rd_protect`` of  110 ps    Timing exception of the microarchitecture (Timing
``hf_icache`` alone                       budget): driven by a register of ``hf_fetch`` with
                                          no logic between; the figure of ``cmp_tag`` is
                                          used, not a measurement of this register
Output delay, maximum, unit     1,625 ps  Outputs settle by 625 ps; 1,000 ps on ``m_*`` ports
Input delay, minimum            30 ps     A neighbouring flop with no logic after it (FF
                                          clock-to-output of ``DFFHQNx1`` is about 34 ps)
Output delay, minimum           -10 ps    The receiving flop needs up to 10 ps of hold time
Input drive                     BUFx2     Typical boundary driver
Output load                     4 fF      About four buffer inputs
==============================  ========  =====================================================

A path from an input straight to an output of ``hf_ifu`` therefore has
250 ps, and one through a unit run alone has none, because the budget allows
no such path. There are no multicycle paths.

Besides the input delays of ``cmp_tag`` and ``rd_protect`` above, which apply
to unit runs of ``hf_icache`` only, there is no timing exception. ``rst_n`` is timed as any
other input and its paths count in every figure. It reaches only the
synchronous reset terms of flops, at the end of their next-state logic, and
the final gates that hold ``m_uop_valid``, ``m_axi_arvalid``,
``m_axi_rready``, ``m_ptw_req_valid``, ``s_fence_ready`` and
``s_apb_pready`` low in reset. No select, enable or handshake of the design
is formed from it, so an input or a valid bit seen in a reset cycle loads
only flops whose own reset wins in that cycle, or data registers that no
valid bit names afterwards. At ``hf_ifu`` the path from ``rst_n`` to those
outputs has the 250 ps of any path from an input to an output. The
electrical repair adds no buffer to the reset net, and no wire delay of a
placed tree is applied to it, as to every other net of the run.

Results
-------

``make synth`` writes one row per design to ``build/syn/summary.txt``: the
cell count, the macro count, the worst slack and the total negative slack in
ps for setup and hold at WC and at BC, and then the worst setup and hold
slack of the paths from ``rst_n`` at WC and at BC, which the figures before
them already include. A negative figure is a violation.
``make synth-hf_ifu`` writes the same row to
``build/syn/reports/asap7/hf_ifu/base/hf_summary.txt``.

Run 10 is ``make synth-hf_ifu`` on commit 146522a, the RTL of run 9 with the
direction-training change of ``hf_bpu_pred`` (the taken exit found among the
reported transfers). Its Yosys step took 40 minutes and peaked at 17.2 GB.
It gives 862,001 cells and 289 macros, a worst setup slack of -827.8 ps at
WC (10.4 million ps total) and +0.8 ps at BC, and hold met at both corners
(+37.4 ps at WC, +2.9 ps at BC). The reset paths give -310.1 ps at WC and
+0.8 ps at BC for setup and +194.1 ps and +121.0 ps for hold. The worst path
is that of run 9, from the early-redirect valid of ``hf_uopc_deliver`` into
the read enable of the metadata macros of ``hf_ftq_train``. Units with the
worst setup slack at WC are ``hf_ftq_train`` (-827.8 ps, 186 failing
endpoints), ``hf_fetch_issue`` (-720.9 ps, 259), the fetch buffer (-706.8
ps, 372), ``hf_uopc`` (-690.2 ps, 13,861), ``hf_ftq`` (-660.2 ps, 2,423) and
``hf_uopc_queue`` (-594.5 ps, 4,422).

Run 9 is ``make synth-hf_ifu`` on commit 3ce8e40, which moves the tag
compares of the loop predictor to F1 and selects the F2 target by the
direction last (section Loop-predictor lookup in F1). Its Yosys step took 47
minutes and peaked at 17.2 GB. It gives 862,026 cells and 289 macros, a
worst setup slack of -824.5 ps at WC (10.6 million ps total) and +1.7 ps at
BC, and hold met at both corners (+37.4 ps at WC, +2.9 ps at BC). The reset
paths give -307.7 ps at WC and +1.7 ps at BC for setup and +193.1 ps and
+120.4 ps for hold. The worst path now starts at the early-redirect valid of
``hf_uopc_deliver`` and ends at the read enable of the metadata macros of
``hf_ftq_train``. The same target on main d90e496, the commit before the
change, gave 857,626 cells, -984.1 ps at WC (12.0 million ps total) and
+6.6 ps at BC, hold met, and -295.8 ps and +6.6 ps for the reset paths,
with the worst path of run 8. Units with the worst setup slack at WC in
run 9 are ``hf_ftq_train`` (-824.5 ps, 186 failing endpoints), the fetch
buffer (-745.9 ps, 372), ``hf_fetch_issue`` (-717.6 ps, 259), ``hf_uopc``
(-690.2 ps, 13,861), ``hf_ftq`` (-656.9 ps, 2,443), ``hf_uopc_queue``
(-633.5 ps, 4,422) and ``hf_tage`` (-539.6 ps, 1,176). Every unit meets
setup at BC. Against main, the paths into the BTB macros went from -153.2 to
-368.8 ps and those into the checkpoint macro of ``hf_ghist`` from +31.1 to
-24.2 ps. Both worst paths start at the early-redirect valid and pass the
redirect merge, the FTQ and F0 (the BTB also ``hf_bpu_pred``'s request),
whose RTL the change leaves as it was, so the difference comes from the
mapping of those units.

Run 8 is ``make synth-hf_ifu`` on commit c29443e, which has every RTL
change of run 7 and the later ones (separate write ports of the predictor
arrays, the FTQ reserve, the delivery-stage hold, the refill protection of a
redirect's first reads, the loop-buffer rules). Its Yosys step took 51
minutes and peaked at 17.2 GB. It gives 855,148 cells and 289 macros, a
worst setup slack of -1,116.0 ps at WC (11.8 million ps total) and +9.3 ps
at BC, and hold met at both corners (+37.4 ps at WC, +2.9 ps at BC). The
worst path is that of run 7, from the bimodal index register of ``hf_tage``
at F2 into the issue slot of the fetch buffer. The reset paths give
-290.0 ps at WC and +9.3 ps at BC for setup and +178.2 ps and +112.3 ps for
hold. Units with the worst setup slack at WC are the fetch buffer
(-1,116.0 ps, 359 failing endpoints), ``hf_uopc_queue`` (-847.7 ps, 4,422),
``hf_ftq_train`` (-766.0 ps, 186), ``hf_fetch_issue`` (-727.3 ps, 250),
``hf_uopc`` (-653.4 ps, 13,953), ``hf_uopc_deliver`` (-615.4 ps, 1,932),
``hf_ftq`` (-568.7 ps, 1,409) and ``hf_tage`` (-505.6 ps, 1,176). Every unit
meets setup at BC.

Run 7 is ``make synth-hf_ifu`` on commit 0bfb6e4, the first whole-design
run with the reset paths timed. It has the micro-op cache fill rule and the
reset changes but none of the later changes (separate write ports of the
predictor arrays, the FTQ reserve, the delivery-stage hold, the refill
protection of a redirect's first reads, the loop-buffer rules). It gives
927,857 cells and 169 macros, a worst setup slack of -931.3 ps at WC (11.9
million ps total) and -38.5 ps at BC, and hold met at both corners (+37.4 ps
at WC, +3.0 ps at BC). The worst path runs from the bimodal index register of
``hf_tage`` at F2 into the issue slot of the fetch buffer. The reset paths
give -414.0 ps at WC and -38.5 ps at BC for setup (the BC figure of the
whole run is this path) and +275.1 ps and +167.3 ps for hold: ``rst_n``
arrives at 1,000 ps and reaches the gates that hold ``m_uop_valid``,
``m_axi_arvalid`` and ``s_fence_ready`` low in reset, whose output delay
leaves 250 ps for the path. Units with the most failing endpoints at WC are
``hf_tage`` (12,128, worst -558.0 ps), ``hf_btb`` (4,569, -66.9 ps),
``hf_uopc_queue`` (4,422, -806.8 ps), ``hf_bpu_pred`` (3,466, -547.3 ps),
``hf_uopc`` (2,888, -281.1 ps) and ``hf_ftq`` (2,313, -424.7 ps).

Run 6 is ``make synth-hf_ifu`` on commit b5f74f2, which has the restaged
fetch pipeline, ITLB answer registers, icache output staging, FTQ views,
prediction side and micro-op cache, and the instruction buffer and banked
micro-op queue of the first decode change, but not the later decode change
(predecode record register, three-entry instruction buffer, queue writes
compared with the redirect in their lanes) or the STATUS fix of ``hf_ctl``.
An earlier start of run 6 on commit e1b3d29 was lost unfinished when the
machine was shut down. The run gives 911,578 cells and 169 macros, a worst
setup slack of -1,623.5 ps at WC (24.3 million ps total, against 29.1
million in run 5) and +392.4 ps at BC, and hold met at both corners
(+37.4 ps at WC, +3.0 ps at BC). Its reset paths were left out of these
figures and gave -2,377.3 ps at WC and -384.9 ps at BC. The worst path starts at the
early-redirect valid of ``hf_uopc_deliver``, runs through the redirect
merge of ``hf_bpu_redirect``, the FTQ read of the redirected entry, the F2
logic of ``hf_bpu_pred`` and the F2 inputs of ``hf_uopc_deliver`` (the
stated exception of design review case U1), and ends in the IF2 target
register of the fetch buffer, five units in one cycle. Units with failing
endpoints, by worst slack at WC:

==============================  ==========  ========  ==========  ========
Unit                            WC (ps)     Failing   BC (ps)     Failing
==============================  ==========  ========  ==========  ========
``u_fetch/u_track/u_buffer``    -1,623.5    613       392.4       0
``u_uopc/u_queue``              -1,590.2    4,422     398.7       0
``u_uopc/u_deliver``            -1,208.5    2,090     592.2       0
``u_fetch/u_issue``             -1,126.4    78        394.7       0
``u_fetch/u_track/u_waypred``   -1,051.0    126       671.6       0
``u_fetch``                     -1,017.3    2         683.1       0
``u_fetch/u_track/u_outq``      -993.5      3         694.1       0
``u_fetch/u_track``             -934.5      10        724.9       0
``u_ftq/u_train/u_meta``        -854.2      16        547.5       0
``u_ftq/u_train``               -847.8      186       565.1       0
``u_ftq/u_train/u_pd``          -820.7      2         558.5       0
``u_ctl``                       -750.0      6         813.8       0
``u_bpu/u_ras``                 -700.1      4,902     570.1       0
``u_ftq``                       -675.0      3,909     434.3       0
``u_uopc/u_ibuf``               -656.7      873       740.9       0
``u_bpu/u_pred/u_tage``         -644.6      14,324    473.9       0
``u_bpu/u_pred/u_ittage``       -632.0      3,461     432.7       0
``u_bpu/u_ghist``               -427.2      1,423     543.6       0
``u_bpu/u_ubtb``                -411.6      5,830     1,059.9     0
``u_bpu/u_pred/u_btb``          -266.9      720       503.7       0
``u_uopc/u_fill``               -247.4      2,881     516.3       0
(top level)                     -179.8      2         668.7       0
``u_bpu/u_sweep``               -176.7      4         670.1       0
``u_bpu/u_ghist/u_ckpt``        -67.2       14        687.8       0
``u_bpu/u_pred``                -55.8       22        781.0       0
``u_bpu/u_f0``                  -45.0       46        775.1       0
``u_pdec``                      -22.8       51        748.3       0
``u_bpu``                       -12.9       1         1,027.9     0
==============================  ==========  ========  ==========  ========

The micro-op cache, icache, ITLB, prefetcher, IF2 stage and the redirect
merge meet at WC. The largest units in cells are ``hf_tage`` (144,102),
``hf_ftq`` (92,291 and 14,292 in its training views), ``hf_uopc_cache``
(70,548), ``hf_uopc_fill`` (63,275), ``hf_icache`` (62,578),
``hf_uopc_queue`` (60,210, from 141,000 before the banks), ``hf_ghist``
(54,436), ``hf_btb`` (52,078) and ``hf_ittage`` (49,178), summed over each
unit's modules in ``synth_stat.txt``.

Build E is synthesized with ``make synth-e-hf_ifu``, the same flow,
constraints and clock on the file list ``rtl/hf_ifu_e.f``, with its reports
under ``build/syn/reports/asap7/hf_ifu/e``. Its first attempt, on commit
4d2acd5, stopped in Yosys because the 32 entries of the micro-op queue were
inferred as one memory of 4,384 bits, above the flow's limit of 4,096
(``SYNTH_MEMORY_MAX_BITS``). The entries are now one vector of flops, which
applies to build P as well. The run on commit edc13f1 gives 731,702 cells
and 62 macros, a worst setup slack of -2,406.4 ps at WC (26.3 million ps
total) and -43.7 ps at BC (7,640.6 ps total), and hold met at both corners
(+34.4 ps at WC, +2.9 ps at BC). The reset paths, left out of these
figures, give -3,108.2 ps at WC and -771.8 ps at BC. The worst path is the early
redirect loop of run 6, from the early-redirect valid of
``hf_uopc_deliver`` through the redirect merge, the FTQ and F2 back into the
delivery stage, continued in E through the IF0 lookup of ``hf_fetch_issue``
into the end-of-supply event registers of ``hf_lbuf``, which are counted
inside ``u_uopc``. Units with failing endpoints, by worst slack at WC:

==============================  ==========  ========  ==========  ========
Unit                            WC (ps)     Failing   BC (ps)     Failing
==============================  ==========  ========  ==========  ========
``u_uopc``                      -2,406.4    2,181     -43.7       317
``u_fetch/u_track/u_buffer``    -1,589.8    373       352.5       0
``u_uopc/u_queue``              -1,366.3    4,422     465.3       0
``u_fetch/u_issue``             -1,159.2    292       562.3       0
``u_uopc/u_deliver``            -1,021.7    1,426     627.6       0
``u_fetch/u_track/u_waypred``   -978.6      80        644.3       0
``u_ftq/u_train``               -875.7      183       561.9       0
``u_ftq/u_train/u_meta``        -872.7      16        533.0       0
``u_ftq/u_train/u_pd``          -815.2      2         556.6       0
``u_fetch/u_track``             -795.8      10        732.0       0
``u_fetch/u_track/u_outq``      -785.5      3         736.7       0
``u_fetch``                     -717.8      2         771.3       0
``u_ftq``                       -602.7      3,713     469.2       0
``u_ctl``                       -600.9      5         828.3       0
``u_bpu/u_ras``                 -561.1      4,897     616.0       0
``u_bpu/u_pred/u_tage``         -481.5      27,810    444.8       0
``u_bpu/u_ubtb``                -402.2      5,766     1,062.3     0
``u_bpu/u_ghist``               -311.2      379       592.0       0
``u_bpu/u_pred/u_btb``          -305.4      720       504.8       0
``u_bpu/u_pred``                -145.0      71        774.3       0
``u_bpu/u_sweep``               -18.9       1         704.7       0
(top level)                     -13.9       2         707.8       0
==============================  ==========  ========  ==========  ========

Two more runs of ``make synth-e-hf_ifu`` were made. Commit 052e168 adds
only the loop-buffer overflow rule to edc13f1 and gives 729,999 cells, 62
macros, -2,340.7 ps at WC (26.4 million ps total), +21.1 ps at BC and hold
met, on the same loop into the record registers of ``hf_lbuf``. The second
attempt at the clock is commit 03aa1d9, with the early redirect selected
last in the redirect broadcast, the F2 discard and the delivery checks
(Early-redirect loop below). It gives 732,468 cells and 62 macros, -1,869.8
ps at WC (14.9 million ps total) and -15.0 ps at BC (3,852.6 ps total, all
in ``u_uopc``), with hold met at both corners (+34.4 ps at WC, +2.9 ps at
BC). The reset paths, left out of these figures, give -2,541.9 ps at
WC and -564.9 ps at BC. The worst path still starts at the early-redirect valid
of ``hf_uopc_deliver`` and runs through the redirect merge, the FTQ read of
the redirected entry, F0's restart with the micro-BTB, the FTQ's allocation
bypass to IF0 and the IF0 lookup of ``hf_fetch_issue`` and ``hf_lbuf`` into
the loop buffer's record registers. The return-stack check of the delivery
stage, the fetch issue fix and the loop-buffer changes that followed
03aa1d9 were not synthesized as a whole design. Units with failing
endpoints on 03aa1d9, by worst slack at WC:

==============================  ==========  ========  ==========  ========
Unit                            WC (ps)     Failing   BC (ps)     Failing
==============================  ==========  ========  ==========  ========
``u_uopc``                      -1,869.8    2,181     -15.0       533
``u_fetch/u_track/u_buffer``    -696.9      340       368.1       0
``u_fetch/u_issue``             -599.9      280       573.5       0
``u_bpu/u_pred/u_tage``         -448.3      25,599    458.4       0
``u_uopc/u_queue``              -425.7      4,422     505.0       0
``u_ftq``                       -378.4      1,478     472.1       0
``u_bpu/u_pred/u_btb``          -284.8      709       511.4       0
``u_uopc/u_deliver``            -283.5      1,117     567.1       0
``u_ftq/u_train``               -162.0      180       575.0       0
``u_ftq/u_train/u_meta``        -159.1      16        546.2       0
``u_bpu/u_ghist``               -121.6      296       597.0       0
``u_fetch/u_track/u_waypred``   -114.3      24        655.1       0
``u_ftq/u_train/u_pd``          -101.5      2         569.8       0
``u_bpu/u_ras``                 -70.3       887       619.7       0
==============================  ==========  ========  ==========  ========

A later run of ``make synth-e-hf_ifu`` is on commit 1e641f2, which has
the loop-buffer, delivery-stage and fetch-hold changes made after 03aa1d9.
Its Yosys step took 21 minutes and peaked at 2.4 GB. It gives 594,176 cells
and 172 macros, a worst setup slack of -2,298.2 ps at WC (7.6 million ps
total) and -132.8 ps at BC (83,138.8 ps total, all in ``u_uopc``), and hold
met at both corners (+34.4 ps at WC, +3.0 ps at BC). The reset paths give
-197.5 ps at WC and +49.6 ps at BC for setup. The worst path starts at the
early-redirect valid of ``hf_uopc_deliver`` again and ends at the fresh flag
of ``hf_lbuf`` and the capture pointers of ``hf_lbuf_capture``. Units with
the worst setup slack at WC are ``u_uopc`` (-2,298.2 ps, 2,245 failing
endpoints), ``hf_fetch_issue`` (-841.2 ps, 293), ``hf_ftq_train`` (-730.4
ps, 183), the fetch buffer (-729.9 ps, 381), ``hf_uopc_queue`` (-540.2 ps,
4,422), ``hf_ftq`` (-518.8 ps, 2,727) and ``hf_tage`` (-442.8 ps, 744).

A run on commit 2cf5c20 adds the capture of the loop around a supplied inner
loop, the final-prediction wait and the IF1 hold behind a micro-op cache
block. Its Yosys step took 27 minutes and peaked at 2.5 GB. It gives 602,865
cells and 172 macros, a worst setup slack of -2,291.2 ps at WC (8.4 million
ps total) and -166.8 ps at BC (83,603.1 ps total, all in ``u_uopc``), and
hold met at both corners (+34.4 ps at WC, +3.0 ps at BC). The reset paths
give -177.8 ps at WC and +57.2 ps at BC for setup. The worst path starts at
the early-redirect valid of ``hf_uopc_deliver`` as before and ends at the
overflow tail of ``hf_lbuf_capture``. The next units at WC are the fetch
buffer (-882.1 ps, 386 failing endpoints), ``hf_fetch_issue`` (-859.8 ps,
293), ``hf_ftq_train`` (-783.5 ps, 183) and ``hf_uopc_queue`` (-603.9 ps,
4,422). The later commits of that work were not synthesized as a whole
design.

The report of ``make synth-e-hf_ifu`` on commit d90e496 gives 601,691
cells and 172 macros, -2,439.8 ps at WC (8.0 million ps total) and
-270.4 ps at BC, with hold met (+34.4 ps at WC, +3.0 ps at BC) and reset
paths of -195.9 ps at WC and +50.3 ps at BC for setup. Its worst path
leaves the early-redirect valid of ``hf_uopc_deliver``, reaches IF0 through
the redirect merge, the FTQ, F0 with the micro-BTB and the FTQ's allocation
bypass at about 2,450 ps, passes the lookup of ``hf_lbuf`` and the issue of
``hf_fetch_issue`` (``lk_issue_lb`` at about 2,960 ps) and then spends about
1,700 ps in the capture rules before it ends at the end-of-supply event
registers. The capture was then restaged (Loop buffer of build E below).
The run on the first step, commit 82bfde7, gives -1,559.7 ps at WC and
-109.1 ps at BC, both from ``s_redirect_valid`` through the drop broadcast
into the same rules. The run on commit 30f8ecd took 22 minutes in Yosys
and peaked at 2.5 GB. It gives 609,194 cells and 172 macros, a worst setup
slack of -1,138.6 ps at WC (4.4 million ps total) and +44.4 ps at BC, and
hold met at both corners (+34.4 ps at WC, +3.0 ps at BC). The reset paths
give -210.6 ps at WC and +44.4 ps at BC for setup. The worst path is the
one of d90e496 up to ``lk_issue_lb`` (about 2,985 ps), which now passes only
the select of the capture outcome and its buffer tree (about 400 ps) into
the outer candidate's head. It still runs through more than two units in
one cycle. The next units at WC are the fetch buffer (-940.7 ps, 378
failing endpoints), ``hf_fetch_issue`` (-803.8 ps, 293), ``hf_ftq_train``
(-800.1 ps, 183) and ``hf_uopc_queue`` (-622.1 ps, 4,422).

Commit 857ca4b adds the capture case for a redirect that names only the
second block of a D1 group (Loop buffer of build E below). Its run of
``make synth-e-hf_ifu`` took 17 minutes in Yosys and peaked at 2.5 GB. It
gives 612,657 cells and 172 macros, a worst setup slack of -1,059.7 ps at
WC (3.9 million ps total) and +57.4 ps at BC, and hold met at both corners
(+34.4 ps at WC, +3.0 ps at BC). The reset paths give -177.1 ps at WC and
+57.4 ps at BC for setup. The worst path is again the one of d90e496 up to
``lk_issue_lb`` (about 2,910 ps), followed by about 390 ps of the outcome
select and its buffer tree into the head of the body. The next units at WC
are the fetch buffer (-797.2 ps, 379 failing endpoints),
``hf_fetch_issue`` (-757.2 ps, 292), ``hf_ftq_train`` (-738.1 ps, 183) and
``hf_uopc_queue`` (-550.8 ps, 4,422).

A run of ``make synth-e-hf_ifu`` on commit 783fdf4, which adds to
857ca4b the RTL merged beside it: the loop-predictor lookup in F1, the F2
exit selection and the direction-training change of the prediction side.
It took 16 minutes in Yosys and peaked at 2.5 GB. It gives 615,342 cells and
172 macros, a worst setup slack of -1,085.0 ps at WC (3.2 million ps total)
and +52.3 ps at BC, and hold met at both corners (+34.4 ps at WC, +3.0 ps at
BC). The reset paths give -190.4 ps at WC and +52.3 ps at BC for setup and
+166.7 ps and +103.9 ps for hold. The worst path runs from the
early-redirect valid of ``hf_uopc_deliver`` into the head of the body in
``hf_lbuf_capture``, as on 857ca4b. The next units at WC are
``hf_fetch_issue`` (-779.7 ps, 293 failing endpoints), ``hf_ftq_train``
(-773.1 ps, 183) and the fetch buffer (-614.8 ps, 322).

Commit bc23b44 splits ``hf_lbuf_capture`` into three modules and packs the
outcome select, with the same behaviour (an equivalence check of the old and
new module cut at every flop found no difference). Its run gives 637,766
cells, a worst setup slack of -1,192.0 ps at WC and +42.7 ps at BC, hold met
(+34.4 ps at WC, +3.0 ps at BC), and reset paths at -215.8 ps at WC. The
worst path is the one of 783fdf4, now into the write enables of the loop
buffer's slot banks.

A run of ``make synth-e-hf_ifu`` on commit 5f4cba4, which adds
the changes between the loop-buffer and icache paths (Build E document,
Decode, Write queue, and Loop buffer, Supply): the write queue, the release
of the icache block behind a loop-buffer block, the wait for F2, the
conversion of an overridden loop-buffer block in IF1 and the issue on trial.
It took 16 minutes in Yosys and peaked at 2.5 GB. It gives 662,570 cells and
172 macros, a worst setup slack of -1,332.7 ps at WC (4.0 million ps total)
and +42.9 ps at BC, and hold met at both corners (+34.4 ps at WC, +3.0 ps at
BC). The reset paths give -215.1 ps at WC and +42.9 ps at BC for setup and
+176.1 ps and +109.4 ps for hold. The worst path still runs from the
early-redirect valid of ``hf_uopc_deliver`` into the loop buffer, here the
write enables of its slot banks. The next units at WC are the fetch buffer
(-1,269.0 ps, 575 failing endpoints), ``hf_ftq`` (-1,200.6 ps, 1,540),
whose head now waits on the loop buffer's lookup through ``fq_ready``, and
``hf_fetch_issue`` (-879.7 ps, 394). The changes add about 25,000
cells.

A run of ``make synth-e-hf_ifu`` on commit 529af94, whose RTL
differs from 5f4cba4 only in fetch: ``hf_fetch_issue`` takes the FTQ pointer
of an overridden block from the fetch buffer instead of a copy of its own.
It took 17 minutes in Yosys and peaked at 2.5 GB. It gives 662,640 cells and
172 macros, a worst setup slack of -1,378.6 ps at WC (4.0 million ps total)
and +37.5 ps at BC, and hold met at both corners (+34.4 ps at WC, +3.0 ps at
BC). The reset paths give -228.4 ps at WC and +37.5 ps at BC for setup and
+182.0 ps and +113.1 ps for hold. The worst path is the one of 5f4cba4, into
the write enables of the slot banks. The next units at WC are the fetch
buffer (-1,209.3 ps, 548 failing endpoints), ``hf_ftq`` (-1,196.3 ps, 1,533)
and ``hf_fetch_issue`` (-876.9 ps, 366).

The latest run of ``make synth-e-hf_ifu`` is on commit fe30398, which has
the unit restaging of section "Units alone on main 8f99ea3 and after
restaging". On main 8f99ea3 the same target gave 677,517 cells, a worst
setup slack of -1,372.6 ps at WC (4.7 million ps total) and +52.5 ps at BC.
On fe30398 its Yosys step took 64 minutes on the loaded machine and peaked
at 4.5 GB. It gives 670,960 cells and 172 macros, a worst setup slack of
-1,042.3 ps at WC (2.2 million ps total) and +24.8 ps at BC, and hold met
at both corners (+34.4 ps at WC, +3.0 ps at BC). The reset paths give
-239.4 ps at WC and +24.8 ps at BC for setup and +179.3 ps and +111.5 ps
for hold. The worst path runs from ``s_redirect_valid`` into the write
enables of the loop buffer's record rows. Units with failing endpoints at
WC:

===============================  ==========  ========
Unit                             WC (ps)     Failing
===============================  ==========  ========
``u_uopc`` (with ``hf_lbuf``)    -1,042.3    1,605
``u_fetch/u_track/u_buffer``     -914.1      584
``u_ftq``                        -795.1      466
``u_ftq/u_train/u_meta``         -660.4      16
``u_ftq/u_train/u_pd``           -655.2      4
``u_ftq/u_train``                -646.7      183
``u_fetch``                      -562.9      6
``u_fetch/u_issue``              -527.0      403
``u_fetch/u_track/u_waypred``    -422.4      59
``u_bpu/u_pred/u_btb``           -291.2      672
``u_bpu/u_ghist``                -240.8      350
(top)                            -239.4      9
``u_bpu/u_ras``                  -196.0      1,536
``u_bpu/u_pred/u_tage``          -137.1      228
``u_uopc/u_queue``               -109.2      4,407
``u_bpu/u_sweep``                -4.7        1
===============================  ==========  ========

Build P's whole design was not synthesized on this RTL.

Run 5 is ``make synth-hf_ifu`` on commit b961101, which has the restaged
TAGE, control unit, fetch pipeline, FTQ, prediction side and micro-op cache
units but not the restaged decode side: 994,837 cells and 170 macros, worst
setup slack -2,363.9 ps at WC (29.1 million ps total, against 52.3 million
in run 4) and -477.0 ps at BC. The worst path is still the one of run 4,
into the instruction buffer of ``hf_uopc``. Hold is met at WC (+35.7 ps)
and missed at BC by 11.3 ps (104.5 ps total) on three paths from flops of
``hf_uopc_deliver`` straight into the write address and enable of the
straddle-write macro of ``hf_ftq``, whose hold time (50 ps) exceeds the
flop's clock-to-output. Units with failing endpoints, by worst slack at WC:

============================  ==========  ========  ==========  ========
Unit                          WC (ps)     Failing   BC (ps)     Failing
============================  ==========  ========  ==========  ========
``u_uopc``                    -2,363.9    800       -477.0      800
``u_uopc/u_ibuf``             -2,039.0    69        -328.6      45
``u_ftq``                     -1,485.8    1,266     441.9       0
``u_uopc/u_queue``            -1,342.3    4,390     34.3        0
``u_uopc/u_cache``            -1,142.1    11,127    506.4       0
``u_fetch/u_issue``           -1,135.8    78        325.8       0
``u_fetch/u_buffer``          -1,108.4    512       412.2       0
``u_uopc/u_deliver``          -729.5      1,984     596.3       0
``u_ftq/u_pd``                -639.3      14        424.7       0
``u_fetch/u_waypred``         -637.5      134       642.8       0
``u_fetch/u_if2``             -622.5      89        437.2       0
``u_fetch/u_itlb``            -578.5      116       386.4       0
``u_fetch/u_prefetch``        -549.2      78        399.2       0
``u_fetch/u_outq``            -544.6      3         684.6       0
``u_uopc/u_fill``             -543.1      2,898     376.9       0
``u_fetch``                   -540.2      13        547.5       0
``u_ftq/u_meta``              -519.1      112       480.6       0
``u_bpu/u_pred/u_tage``       -482.4      14,460    488.3       0
``u_ftq/u_sd``                -472.1      7         504.1       0
``u_bpu/u_pred/u_ittage``     -455.5      3,460     467.9       0
``u_ctl``                     -338.6      6         794.1       0
``u_bpu/u_ghist``             -315.3      1,398     584.3       0
``u_bpu/u_pred/u_btb``        -192.9      718       549.5       0
``u_bpu/u_ras``               -187.4      1,584     648.9       0
``u_fetch/u_icache``          -100.0      33        571.9       0
(top level)                   -81.6       19        86.5        0
``u_bpu/u_ghist/u_ckpt``      -18.2       7         698.5       0
============================  ==========  ========  ==========  ========

Run 4 is ``make synth-hf_ifu`` on commit 78722a7, the design as it stood
before the restaging for the timing budget, with the setup uncertainty of
250 ps in place of 50 ps: 1,055,831 cells and 167 macros, worst setup slack
-2,204.0 ps at WC (52.3 million ps total) and -418.0 ps at BC, hold met at
both corners (+39.4 ps WC, +3.0 ps BC). The worst path is the one of run 3,
from ``s_redirect_valid`` through the drop broadcast into the instruction
buffer of ``hf_uopc``. The timing step of this run was stopped once by the
machine running out of memory and was run again alone on the same netlist.
Units with failing endpoints, by worst slack at WC:

============================  ==========  ========  ==========  ========
Unit                          WC (ps)     Failing   BC (ps)     Failing
============================  ==========  ========  ==========  ========
``u_uopc``                    -2,204.0    800       -418.0      800
``u_uopc/u_cache``            -2,010.1    10,935    303.8       0
``u_uopc/u_ibuf``             -1,918.4    69        -278.5      41
``u_uopc/u_queue``            -1,791.3    4,390     22.1        0
``u_fetch``                   -1,567.5    167       67.4        0
``u_fetch/u_buffer``          -1,566.2    512       369.1       0
``u_ctl``                     -1,318.3    590       350.2       0
``u_fetch/u_waypred``         -1,251.0    3,952     499.6       0
``u_fetch/u_outq``            -1,162.9    1,483     557.2       0
``u_uopc/u_deliver``          -1,154.3    1,924     564.9       0
``u_ftq``                     -1,123.7    3,803     296.0       0
``u_bpu/u_ras``               -1,081.3    4,507     604.3       0
``u_uopc/u_fill``             -1,018.6    2,899     161.4       0
``u_bpu/u_pred/u_tage``       -898.3      15,855    217.5       0
``u_fetch/u_prefetch``        -877.4      126       362.1       0
``u_ftq/u_meta``              -842.1      112       340.0       0
``u_fetch/u_itlb``            -573.1      116       384.3       0
``u_bpu/u_ghist``             -568.6      2,783     540.9       0
``u_bpu/u_pred/u_ittage``     -407.3      3,420     498.7       0
``u_bpu/u_ubtb``              -302.3      5,830     683.1       0
(top level)                   -173.0      33        46.0        0
``u_bpu/u_pred/u_btb``        -106.7      4,767     597.5       0
``u_fetch/u_icache``          -61.6       15        597.0       0
``u_bpu/u_pred``              -21.8       70        827.7       0
============================  ==========  ========  ==========  ========

Run 3 is ``make synth-hf_ifu`` on commit f54eee3, the first with the
registered backend redirect, timed with the same steps: 1,057,796 cells and
167 macros, worst setup slack -2,014.5 ps at WC (28,189 ns total) and
-210.6 ps at BC, hold met at both corners (+39.4 ps WC, +3.0 ps BC). The
worst path starts at ``s_redirect_valid``, passes the drop broadcast of
``hf_bpu_redirect`` and then spends about 2.9 ns in the alignment and decode
logic of ``hf_uopc_ibuf`` before ``d1_cause_reg``. Units with failing
endpoints at WC, by worst slack:

==========================  ===========  ==========
Unit                        WC slack     Failing
==========================  ===========  ==========
``u_uopc``                  -2,014.5 ps  800
``u_uopc/u_ibuf``           -1,706.4 ps  69
``u_uopc/u_cache``          -1,354.0 ps  10,935
``u_uopc/u_queue``          -1,182.4 ps  4,390
``u_fetch``                 -1,084.8 ps  162
``u_fetch/u_buffer``        -980.6 ps    508
``u_fetch/u_waypred``       -811.3 ps    3,900
``u_bpu/u_pred/u_tage``     -776.1 ps    6,377
``u_uopc/u_fill``           -713.3 ps    2,893
``u_ctl``                   -709.3 ps    320
``u_fetch/u_prefetch``      -608.4 ps    126
``u_fetch/u_outq``          -606.1 ps    1,483
``u_ftq``                   -600.5 ps    159
``u_bpu/u_ras``             -574.4 ps    48
``u_uopc/u_deliver``        -565.9 ps    1,923
``u_fetch/u_itlb``          -246.9 ps    116
``u_bpu/u_ghist``           -217.7 ps    1,024
``u_ftq/u_meta``            -126.1 ps    16
``u_bpu/u_pred/u_ittage``   -45.7 ps     1,703
==========================  ===========  ==========

``hf_bpu_redirect``, ``hf_bpu_f0``, ``hf_ubtb``, ``hf_btb``, ``hf_pdec`` and
the icache have no failing endpoint in run 3. The run predates the R5
overflow flags, the per-entry loop predictor update, the corrector's
recent-write forwarding and the way-prediction change.

Runs 1 and 2 were the first two of ``make synth-hf_ifu``. The unit designs of ``make
synth`` were not run, because the whole design completes and the per-unit
table below gives each unit's slack inside it. Both runs fail timing.

Run 1 is main 2b5f5a2. Its raw column is the timing step as it then stood
(no electrical repair, reset timed with the data inputs), and the next column
applies the timing steps of commit b41f541 to the same netlist. Run 2 is
commit 2d2349c, which adds to main's fetch and decode split the corrector
tables on macros, the one-hot F2 select of ``hf_tage`` and the ``hf_ras``
top searched from registers, timed with the steps of b41f541. The history
and stale-flag write changes of commit 4d25b53 came after run 2 and have
not been synthesized.

========================================  ==============  ==============  ==============
Figure                                    Run 1, raw      Run 1           Run 2
========================================  ==============  ==============  ==============
RTL                                       main 2b5f5a2    main 2b5f5a2    commit 2d2349c
Timing steps                              before repair   b41f541         b41f541
Cells                                     1,102,654       1,102,654       1,046,439
Macros                                    163             163             167
WC setup, worst slack (ps)                -3,944.1        -2,773.7        -2,519.1
WC setup, total negative slack (ps)       -140,304,800    not measured    -84,745,112
WC hold, worst slack (ps)                 38.3            not measured    38.3
BC setup, worst slack (ps)                -703.1          -544.1          -463.6
BC setup, total negative slack (ps)       -4,589,536      not measured    -2,187,056
BC hold, worst slack (ps)                 3.0             not measured    3.0
Reset paths, WC setup (ps)                included        -3,133.0        -2,911.6
Reset paths, BC setup (ps)                included        not measured    -654.4
========================================  ==============  ==============  ==============

Cells per unit
~~~~~~~~~~~~~~

Cell counts are from ``synth_stat.txt`` of ``make synth-hf_ifu``, summed over
each unit's kept modules (macros count as one cell each).

===========================  ============  ============
Unit                         Run 1         Run 2
===========================  ============  ============
``hf_tage``                  217,916       148,954
``hf_uopc_queue``            144,778       140,851
``hf_ftq``                   111,897       112,661
``hf_uopc_cache``            111,282       110,722
``hf_icache``                64,609        64,353
``hf_ghist``                 64,204        64,359
``hf_uopc_fill``             62,081        62,074
``hf_btb``                   51,726        50,915
``hf_ittage``                43,826        45,727
``hf_ubtb``                  31,339        31,306
``hf_itlb``                  31,245        31,255
``hf_uopc_ibuf``             30,094        31,849
``hf_fetch``                 27,516        2,863
``hf_ras``                   25,927        39,340
``hf_pdec``                  18,704        18,795
``hf_ctl``                   16,114        15,889
``hf_uopc_deliver``          14,471        14,095
``hf_uopc_decode (8)``       11,100        11,068
``hf_fetch_outq``            7,800         7,793
``hf_uopc``                  7,497         7,464
``hf_bpu_pred``              4,247         4,393
``hf_bpu_f0``                2,329         2,339
``hf_bpu_redirect``          1,139         1,019
hf_ifu and hf_bpu glue       813           813
``hf_fetch_waypred``                       22,079
``hf_fetch_buffer``                        3,463
Total                        1,102,654     1,046,439
===========================  ============  ============

``hf_tage`` is the largest unit. Its cells in the first run were spent as
follows:

===============================================  ========  =================================
Part                                             Cells     Change since
===============================================  ========  =================================
Corrector tables, four 128 x 24 in flops         68,712    One ``fakeregfile_128x64`` each
Tagged tables, stale flags and bank select       56,435
Loop predictor (32 entries, 48 checkpoints)      41,485
Tagged banks, write queues                       24,498
Forward buffers of recent row writes             15,016
``hf_tage`` own logic                            6,210     Per-table training and the F2
                                                           select in their own modules
Corrector logic, bimodal, macros                 5,560
===============================================  ========  =================================

Worst setup slack per unit
~~~~~~~~~~~~~~~~~~~~~~~~~~

From ``hf_units.txt`` of ``make synth-hf_ifu``, reset paths excluded. The
run 1 column applies the same timing steps to the first run's netlist. A unit
is named by up to three levels of instances, and an endpoint counts for the
unit that holds it.

============================  ==========  ==========  ==========  ==========  ==========
Unit                          Run 1 WC    Run 2 WC    Failing     Run 2 BC    Failing
                              (ps)        (ps)        at WC       (ps)        at BC
============================  ==========  ==========  ==========  ==========  ==========
(top level)                   27.0        44.0        0           256.8       0
``u_bpu``                     -443.6      -664.0      1           524.8       0
``u_bpu/u_f0``                -464.6      -407.3      121         551.5       0
``u_bpu/u_ghist``             -929.7      -1,051.3    3,306       242.9       0
``u_bpu/u_ghist/u_ckpt``      -171.6      -180.7      35          652.2       0
``u_bpu/u_pred``              -583.6      -827.7      140         444.1       0
``u_bpu/u_pred/u_btb``        -414.3      -446.5      5,415       524.5       0
``u_bpu/u_pred/u_ittage``     -959.5      -997.7      3,701       270.1       0
``u_bpu/u_pred/u_tage``       -1,806.6    -1,707.9    17,721      -88.8       319
``u_bpu/u_ras``               -2,773.7    -1,912.8    4,512       -80.0       48
``u_bpu/u_redirect``          519.7       668.8       0           1,075.5     0
``u_bpu/u_sweep``             926.7       898.4       0           1,186.1     0
``u_bpu/u_ubtb``              -861.5      -1,075.5    5,830       329.6       0
``u_ctl``                     -1,941.9    -1,940.2    896         -98.3       185
``u_fetch``                   -2,147.3    -2,226.1    236         -295.5      105
``u_fetch/u_buffer``                      -2,227.7    508         -230.4      508
``u_fetch/u_icache``          -604.4      -564.5      1,945       489.6       0
``u_fetch/u_icache/u_mshr``   -450.8      -426.0      410         553.1       0
``u_fetch/u_itlb``            -1,131.3    -1,083.4    116         250.4       0
``u_fetch/u_outq``            -1,780.1    -1,848.5    1,485       -49.6       1,480
``u_fetch/u_prefetch``        -1,225.3    -1,600.4    127         -24.4       49
``u_fetch/u_waypred``                     -1,995.0    3,961       -124.8      3,893
``u_ftq``                     -1,709.0    -1,811.4    6,560       -36.0       134
``u_ftq/u_meta``              -895.6      -1,027.8    128         336.2       0
``u_pdec``                    -470.9      -461.2      827         529.0       0
``u_uopc``                    -2,538.7    -2,519.1    800         -463.6      800
``u_uopc/u_cache``            -1,723.3    -1,592.8    11,020      400.1       0
``u_uopc/u_deliver``          -1,662.3    -1,796.5    1,646       -28.4       1,240
``u_uopc/u_fill``             -1,586.8    -1,434.8    2,908       75.1        0
``u_uopc/u_ibuf``             -2,206.4    -2,162.1    2,441       -293.7      41
``u_uopc/u_queue``            -2,354.3    -2,397.9    4,392       -305.2      4,390
============================  ==========  ==========  ==========  ==========  ==========

Failing paths
~~~~~~~~~~~~~

The worst path of every failing unit starts at the backend redirect input
``s_redirect_valid``, which arrives at 1,000 ps. It passes ``hf_bpu_redirect``,
then ``hf_ftq`` (about 450 ps), then ``hf_bpu_redirect`` again (about 400 ps),
and only then reaches the units that act on the redirect, about 1,750 ps
after the clock edge. The table gives these paths for the first run with the
timing steps of the second (the same logic is in both runs), as the arrival
time in ps at the first cell of each unit along the path:

=====================================  =======  ===========================================
Endpoint                               Slack    Path after ``hf_bpu_redirect`` at 1,749 ps
=====================================  =======  ===========================================
``u_bpu.u_ras/top_addr[14]``           -2,774   ``hf_bpu_pred`` 2,143, ``hf_ras`` 2,826
``u_uopc/d1_cause_reg[0]``             -2,539   ``hf_uopc_ibuf`` 2,015, ``hf_uopc`` 4,661
``u_fetch/uc_rd_pair_way[0]``          -2,147   ``hf_ftq`` 2,154, ``hf_fetch`` 2,872,
                                                ``hf_uopc_cache`` 3,144, ``hf_fetch`` 4,556
``u_ctl/count_reg[13][35]``            -1,942   ``hf_bpu_pred`` 2,143, ``hf_uopc_deliver``
                                                2,804, ``hf_fetch`` 3,731, ``hf_ctl`` 4,022
``u_tage/u_loop/spec_reg[270]``        -1,807   ``hf_bpu_pred`` 2,031, ``hf_tage`` 2,140,
                                                ``hf_tage_loop`` 2,259 to 4,230
``u_ftq/hit_way_reg[18][0]``           -1,709   ``hf_uopc_deliver`` 2,804, ``hf_fetch``
                                                3,708, ``hf_ftq`` 3,967
``u_bpu.u_ghist/hist_reg[5]``          -930     ``hf_bpu_f0`` 1,838, ``hf_ubtb`` 2,056,
                                                ``hf_bpu_f0`` 2,614, ``hf_ghist`` 2,707
``u_bpu.u_ubtb/way_valid_reg[38]``     -862     ``hf_bpu_pred`` 2,143, ``hf_ubtb`` 2,920
``u_pdec/hold_insn_reg[469]``          -471     ``hf_fetch_outq`` 2,151, ``hf_pdec`` 2,502
``u_bpu.u_f0/pc_reg[22]``              -465     ``hf_bpu_f0`` 1,838, ``hf_ubtb`` 2,056,
                                                ``hf_bpu_f0`` 2,614
=====================================  =======  ===========================================

The redirect inputs come from backend flops, and the architecture allows them
to address an array in their arrival cycle and nothing deeper. The redirect
is now registered in ``hf_bpu_redirect`` (design review cases S1 and RR1 to
RR4): fetch, predecode, decode and the micro-op queue drop their blocks on
the port's valid alone, and the FTQ rewrite, history, return-stack and loop
repairs act on registered fields in the next cycle. Runs 1 and 2 were
measured before that change and run 3 after it. The unit runs below put
1,000 ps of input delay on
every input, so the old path from the port through ``hf_ftq`` shows only in
the whole design.

=========================  ==================  ==================
Run (WC setup)             before the change   after the change
=========================  ==================  ==================
``make synth-hf_ftq`` WNS  -1,383.8 ps         -1,408.2 ps
``make synth-hf_bpu`` WNS  -959.5 ps           -1,139.2 ps
``make synth-hf_bpu`` TNS  -8.50 million ps    -6.28 million ps
=========================  ==================  ==================

Inside ``hf_bpu`` the worst slack of the return stack went from -678 to
-541 ps, of the history from -620 to -593 ps and of TAGE from -589 to
-397 ps, while the loop predictor's went from -960 to -1,139 ps, with its
worst path now starting at the early-redirect valid. Both ``hf_bpu`` runs
predate the per-entry update of the loop predictor described below. The
worst path of ``hf_ftq`` is an input-to-output path in both runs.

Inside the predictor units the following structures are deep or large:

* The ``hf_ras`` repair reads the checkpoint position (48 to 1), steps it and
  searches the 48 overlay nodes for the youngest live write at the new
  position, all from the redirect. The search for the F2 return-stack op was
  on the same path in the first run. It is now searched from registers for
  each outcome of the op (no op, same position, pop), and the late op bits
  only select among the results.
* ``hf_tage_loop`` applied training of both slots, then the repair, then the
  F2 speculative step, in one block whose indices depended on the previous
  step, a chain of about 60 gates (2.0 ns at WC) after its inputs. Each entry
  now applies the three steps to its own state from selects decoded per
  entry, and the checkpoint record is the only value read across entries.
  The unit alone was synthesized before and after the change with the
  boundary constraints above (``make synth-hf_tage_loop
  SYN_UNITS=hf_tage_loop``, WC):

  ======================================  ============  ============
  Figure                                  Before        After
  ======================================  ============  ============
  Cells                                   41,598        32,983
  Worst setup slack, register endpoint    -886.7 ps     17.3 ps
  Worst setup slack, lookup output        -262.1 ps     -340.5 ps
  Total negative setup slack              -806,404 ps   -5,510 ps
  ======================================  ============  ============

  The lookup outputs fail only under the unit constraints, which give a
  path from an input to an output 450 ps. In ``hf_tage`` the block start and
  the BTB slot offsets of the lookup come from flops.
* The F2 provider and alternate select of ``hf_tage`` was a chain of eight
  multiplexers per slot after the tag compares. It is now a one-hot AND-OR
  select (``hf_tage_select``) of logarithmic depth.
* ``hf_ghist`` keeps the 52 history tap multiplexers of 1,024 to 1, about
  64,000 cells with the history buffers. Their selects come from registers,
  and its failing paths enter from the redirect.
* The redirect reaches the instruction buffer, the D1 lanes and the micro-op
  queue of ``hf_uopc`` only as a clear of valid bits, and D0 reads only
  registers of the buffer and the queue, since predecode passes each block
  with its final end. The micro-op queue is 16 banks of two rows behind a
  lane rotator instead of 32 entries with a 16-way input multiplexer each.
  The queue alone, with the boundary constraints above (``make
  synth-hf_uopc_queue SYN_UNITS=hf_uopc_queue``, WC), has 60,451 cells and a
  worst setup slack of +205.4 ps, on the path from the entry valid bits to
  ``m_uop_valid``, with hold met. The buffer alone (``make
  synth-hf_uopc_ibuf SYN_UNITS=hf_uopc_ibuf``) has 32,821 cells and a worst
  setup slack of -653.0 ps at WC, on a path from the head pointer through
  the D0 selection to ``d1_valid_reg``, so D0 still needs the ranks formed
  ahead of it. ``make synth-hf_uopc`` before the change gave 383,873 cells
  and -1,767.7 ps at WC, with ``u_ibuf`` at -1,252.8 ps (31,895 cells) and
  ``u_queue`` at -442.8 ps (142,205 cells). The run of ``hf_uopc`` after
  the change was not completed.

Unit runs of TAGE and the control unit
--------------------------------------

``make synth-hf_tage`` applies the timing budget of the architecture at the
ports of ``hf_tage``. It was run on commit 6c1af2d and on commit e400cc0,
which changes the following:

* The provider and alternate select and the use of the alternate move from
  F2 to F1, on the rows as read, and their results are held for F2, so the
  TAGE directions and metadata leave flops.
* The corrector compares its sums with the threshold in F1.
* The loop predictor forms its hit, use, direction and entry for each of the
  16 parcel offsets from its registers, and the BTB slot offsets only select
  among them, for the final direction as well.
* A decay sets the stale flags in the cycle after it, and a read in that
  cycle takes the pending plane with the flags. The plane clear of the
  queued and recently written rows loads only the bits of the plane.

Figure (WC unless named)              Commit 6c1af2d    Commit e400cc0
Cells                                 148,438           143,514
Macros                                28                28
Worst setup slack                     -695.8 ps         -524.0 ps
Total negative setup slack            -118,436 ps       -10,255 ps
Failing setup endpoints               1,246             26
Worst hold slack                      27.6 ps           27.6 ps
Worst setup slack, BC                 -325.1 ps         -258.0 ps
Worst hold slack, BC                  -3.1 ps           -2.5 ps

The failing endpoints of the first run, by path:

==================================================  ========  =========
Path                                                Slack     Endpoints
==================================================  ========  =========
BTB slot offset to the final direction              -695.8    2
BTB slot offset to the loop metadata                -659.8    24
Update metadata to the stale flags (decay)          -108.4    1,024
Update metadata to the queued rows (decay)          -57.3     190
F2 tag compare to the TAGE direction                -44.7     4
Update metadata to the recent row writes (decay)    -7.9      2
==================================================  ========  =========

In the second run 24 endpoints are loop fields of the metadata output,
reached from the BTB slot offset input (-524.0 ps). These are paths from an
input to an output, which the budget does not allow, and they remain
because the loop tag of a slot depends on its BTB offset, which arrives at
F2. The other two are the final directions (-456.4 ps), whose worst path
starts at the F2 block start register and runs through the loop lookup of
the 32 entries, which settles about 1,080 ps after the clock edge instead
of 625 ps. The lookup reads entry state that the training, the repair and
the speculative step of the block before can change in the cycle before,
so it cannot simply move to F1. The slot offset input drives the per-entry compares of the speculative
step and the offset multiplexers, and the single-pass ABC mapping buffers it
through a chain of five buffers before the multiplexers. The hold figure at BC is a write address of a corrector macro
taken from the update metadata input. The ITTAGE select was made a one-hot
select of the same kind, so the BTB target passes only the final
multiplexer and the alternate compare, but ``hf_ittage`` was not
synthesized alone.

``make synth-hf_ctl`` was run on commit 6c1af2d, on commit e400cc0, whose
``hf_ctl`` registers every event input, and on commit 9b426f6, which also
holds the APB address from the setup phase:

====================================  ==========  ==========  ==========
Figure (WC)                           6c1af2d     e400cc0     9b426f6
====================================  ==========  ==========  ==========
Cells                                 15,879      15,983      16,697
Worst setup slack                     -175.0 ps   -138.2 ps   -91.8 ps
Total negative setup slack            -4,958 ps   -4,025 ps   -1,035 ps
====================================  ==========  ==========  ==========

The unit run times the event inputs at 625 ps, so it did not show the path
of run 3 through three units. In every run the only failing paths end at
``s_apb_prdata`` and ``s_apb_pslverr``. They start at the address in the
first two runs and at ``s_apb_psel`` in the third, where ABC merges the
access-phase gating into the read multiplexer. Every event input now ends
at a register of ``hf_ctl``.

Fetch and FTQ unit runs
-----------------------

``make synth-hf_fetch`` and ``make synth-hf_ftq`` were run on commit 6c1af2d
(before) and on the commits that register the fetch-side outputs and move
the FTQ's predecoded transfers into macros (after: a8c67bb for ``hf_fetch``,
8a54d1a for ``hf_ftq``). Both apply the port budget of the architecture, so
every failing endpoint of these runs is an output port reached from an
input or from deep logic.

=======================================  ============  ============  ============  ============
Figure (WC setup)                        hf_fetch      hf_fetch      hf_ftq        hf_ftq
                                         before        after         before        after
=======================================  ============  ============  ============  ============
Cells                                    132,652       129,849       120,367       95,969
Macros                                   12            12            16            19
Worst slack (ps)                         -1,303.0      -723.0        -1,943.8      -1,087.1
Total negative slack (ps)                -46,314.8     -37,338.4     -460,168.1    -399,816.8
Failing endpoints                        72            54            874           834
=======================================  ============  ============  ============  ============

Inside ``hf_fetch`` no sub-unit fails in either run. The unit run gives
every input 625 ps, while in run 3 inputs of fetch arrived later from other
units. The worst slack of each sub-unit (WC, ps) moved as follows, where
``hf_fetch`` itself held the logic of ``u_issue`` and ``u_if2`` before:

=====================  ========  ========
Sub-unit               Before    After
=====================  ========  ========
``u_issue``            none      584.7
``u_if2``              none      209.9
``u_buffer``           283.3     281.3
``u_waypred``          779.1     1,063.2
``u_outq``             775.2     1,048.6
``u_prefetch``         143.1     201.1
``u_itlb``             117.2     113.5
``u_icache``           581.5     527.5
``u_icache/u_mshr``    693.2     693.2
=====================  ========  ========

The worst paths before the change were, for ``hf_fetch``, the ITLB lookup
of a prefetch probe into ``pf_ready`` (-1,303 ps) and the redirect pointer
into the combinational event outputs (-1,154 ps), and for ``hf_ftq`` the
redirect pointer through the prefetch pointer clamp into ``pf_start_pc``
(-1,944 ps). The changes:

* ``hf_fetch`` registers its events and the hit-way write-back to the FTQ,
  and drives ``uc_rd_valid`` from the IF1 registers alone.
* ``hf_prefetch`` takes a block only into an empty register or over a
  skipped block, so ``pf_ready`` leaves its flops.
* ``hf_fetch_outq`` offers its head from flops and writes the slot after
  the tail without waiting for the push, which keeps the IF2 delivery
  decision off the enables of its entry flops (1,483 failing endpoints in
  run 3).
* ``hf_fetch_waypred`` writes its two way tables from a register one cycle
  after IF2, with the register forwarded to the reads, which takes the tag
  compare off the enables of its table flops (3,900 failing endpoints in
  run 3).
* ``hf_ftq`` registers the block offered to prefetch, read one cycle ahead.
  It keeps the predecoded transfers of every entry, which only training
  reads, in two one-read-one-write macros read with the metadata one cycle
  ahead of presentation (5,328 flops fewer), one for the write-back of
  predecode or the micro-op cache and one for the straddle write of the
  delivery stage, which can come in the same cycle. A later commit reads
  each of the two macros only for an entry whose transfers it holds, and it
  has not been synthesized.

The remaining failures are input-to-output paths. In ``hf_ftq`` the worst
runs from the redirect through the commit rewrite into ``cm_ret_addr``
(-1,087 ps), and the read ports addressed by other units' pointers
(``fq_*``, ``lk_*``, ``bl_*``, ``pe_*``, ``de_*``, ``ue_*``, ``un_*``) follow.
In ``hf_fetch`` they are the micro-op cache lookup address (``uc_lk_va``,
``uc_lk_end``, -723 ps), which IF0 selects from the FTQ head and the fetch
buffer, the hand-over to the delivery stage (``uc_take``, -330 ps), which
depends on the delivery stage's own compare result, and ``fq_ready``
(-129 ps), which takes the backend redirect's drop so that nothing is taken
from the FTQ in its arrival cycle.

Fetch pipeline units
~~~~~~~~~~~~~~~~~~~~

Each fetch-side unit was synthesized alone with the budget at its ports
(``make synth-hf_fetch_buffer``, ``make synth-hf_prefetch``, ``make
synth-hf_fetch_if2``, ``make synth-hf_fetch_waypred``, ``make
synth-hf_fetch_outq``, ``make synth-hf_fetch_issue``, ``make
synth-hf_fetch_track``, WC setup), and ``hf_fetch`` with ``make
synth-hf_fetch``, before the changes below on commit e1b3d29 and after
them on commit ee1260b (the buffer, IF2, prefetch and track runs on commit
a6a4200, whose versions of those files are the same). ``hf_fetch_outq`` is run at its default entry width
of 64 bits, against 363 in ``hf_fetch``. ``hf_fetch_track`` is new, so it
has no before figure. ``hf_fetch_waypred`` and ``hf_fetch_outq`` did not
change and were not run again.

==========================  ========  ==========  ===========  ========  ==========  ===========
Unit                        Cells     WNS (ps)    TNS (ps)     Cells     WNS (ps)    TNS (ps)
                            before    before      before       after     after       after
==========================  ========  ==========  ===========  ========  ==========  ===========
``hf_fetch_buffer``         3,593     -780.6      -24,040.9    5,040     109.3       0.0
``hf_prefetch``             686       -226.3      -305.1       620       194.1       0.0
``hf_fetch_outq``           1,644     262.7       0.0
``hf_fetch_if2``            966       -365.0      -3,076.2     439       -311.6      -2,329.1
``hf_fetch_waypred``        22,129    -527.2      -2,033.3
``hf_fetch_issue``          889       -481.2      -17,540.1    931       -495.0      -25,794.6
``hf_fetch_track``                                             34,504    -543.9      -4,043.4
``hf_fetch``                129,849   -895.7      -56,573.9    133,035   -883.2      -45,142.4
==========================  ========  ==========  ===========  ========  ==========  ===========

Hold is met at both corners in every run. The changes:

* The fetch buffer names each block's entry by bits 1:0 of its FTQ pointer
  and its epoch by bits 3:2 (Fetch units, section Fetch pipeline), so the
  entry of a new block needs no sum of the head, the survivors and the pop,
  which ran from the redirect to ``alloc_slot`` and ``alloc_epoch``
  (-780.6 ps). The redirect tests each entry alone, and the survivor count
  selects among next states formed ahead for every count.
* The fields that IF2 reads from the block's entry (end, direction, target,
  the micro-op cache failure flag), whether the entry still holds the block
  and where it stands against the head are registered in the buffer from
  the state after each cycle, and the issue slot is a register. The outputs
  of ``hf_fetch_buffer`` now leave flops, and its worst path ends at
  ``ic_hold``.
* The record of the last delivered block moved from ``hf_fetch_if2`` into
  the buffer, which forms the skip expectation of the next head a cycle
  ahead, so ``uc_head_skip`` and ``fp_skip`` leave a flop.
* The way of a block issued again in the cycle of its own compare and the
  drop of a buffered block by the redirect of its issue cycle are applied in
  ``hf_fetch_issue``, the unit that registers them, in place of the buffer's
  outputs. ``hf_fetch_issue`` alone is worse for it (-495.0 ps against
  -481.2 ps, and -25,794.6 ps of total negative slack against
  -17,540.1 ps), because the drop broadcast now reaches its outputs
  ``issue_new`` and ``uc_lk_va`` through a compare of its own, where it
  came from the buffer before.
* The ITLB lookup address and the free tag port of a probe are decided
  from IF1 without the redirect's kill (``if1_icache``, a new output of
  ``hf_fetch_issue``). Before, the drop broadcast passed the kill, the
  address select and the ITLB compare into the prefetch, ITLB request and
  IF2 tag registers.
* ``hf_prefetch`` requests its tag read from flops, and ``hf_fetch`` enables
  the read with ``pf_room`` and cancels the compare with the stop. The stop
  reaches only valid bits in ``hf_prefetch``.
* The hand-over to the micro-op cache delivery stage no longer tests the
  redirect, and ``hf_uopc_deliver`` clears the valid bit of a block that the
  redirect of the hand-over cycle drops.
* ``hf_fetch_buffer``, ``hf_fetch_waypred``, ``hf_fetch_if2`` and
  ``hf_fetch_outq`` are instantiated in ``hf_fetch_track``, so that
  ``hf_fetch`` stays below 600 lines. Their instance names in ``make
  synth-hf_ifu`` become ``u_fetch/u_track/u_buffer`` and so on.

``hf_fetch_buffer``, ``hf_prefetch`` and ``hf_fetch_outq`` meet the budget
alone. Every failing endpoint of ``hf_fetch_if2``, ``hf_fetch_waypred`` and
``hf_fetch_track`` is an output port reached from an input in the same
cycle, and none is a register:

* ``hf_fetch_if2`` forms the IF2 outcome (``deliver``, ``pop``,
  ``head_fail``, ``hit``, ``cmp_valid``, ``reread_ok``, ``uc_take``) from
  the icache compare, the delivery stage's state and the drop broadcast of
  the same cycle, and the output queue, the fetch buffer, IF1 and the icache
  act on it in that cycle. Registering it would put the push into the output
  queue a cycle later, a cycle that the 8-cycle redirect budget of an icache
  hit does not have. Meeting the budget needs each of those units to form
  its own copy from the compare, which touches ``hf_fetch_issue`` and
  ``hf_icache``.
* ``hf_fetch_waypred`` chooses the way of a new block from the FTQ head of
  the same cycle (``fq_start_pc`` through the set way table and the window
  compares to ``new_way``). Choosing it in IF1 from registers would move work
  between cycles at the ports of ``hf_fetch_issue`` and has not been planned.
* In ``hf_fetch`` the failing outputs are ``uc_lk_va`` and ``uc_lk_end``
  (-883.2 ps), which ``hf_fetch_issue`` selects from the buffer and the FTQ
  head with the drop of the buffered block, ``fq_ready`` (-549.9 ps, the
  backend drop) and ``uc_take`` (-114.4 ps against -617.9 ps before, now
  from ``uc_cmp_ok`` and ``uc_pop`` of the delivery stage). 58 endpoints
  fail against 157 before. The only failing registers are four of the
  buffer (worst -105.7 ps, ``issue_slot``), reached from the drop broadcast
  through the IF2 outcome (``head_fail``, ``replay_now``) that steps the
  issue count. The prefetch, ITLB and IF2 registers meet the budget
  (+188.5, +133.3 and +189.2 ps).

These runs precede the merge of the ITLB answer registers and the icache
output staging, which changes ``hf_prefetch`` (translation decided in P2),
``hf_fetch_if2`` (no translation registers), ``hf_fetch_track`` and
``hf_fetch``. Those units were not synthesized again after the merge.

Delivery-stage wait flag
~~~~~~~~~~~~~~~~~~~~~~~~

The hold of a micro-op cache block in IF2 behind a waiting head adds the
input ``uc_wait`` to ``hf_fetch``, timed with an input delay of 150 ps
(Constraints). ``make synth-hf_fetch`` at WC, on commit e658b6c before the
hold and on commit 021da12 with it:

===========================  ============  ============
Figure                       e658b6c       021da12
===========================  ============  ============
Cells                        131,752       131,529
Worst setup slack            -1,001.1 ps   -1,015.0 ps
Total negative setup slack   -85,704.5 ps  -82,723.2 ps
Worst setup slack, BC        -672.4 ps     -679.6 ps
===========================  ============  ============

The worst path of both runs starts at the drop broadcast (``rd_flush_self``)
and ends at ``uc_lk_issue_lb``. The paths from ``uc_wait`` end at
``uc_lk_issue_lb`` at 644.3 ps and at ``uc_lk_issue`` at 631.5 ps, 19.3 ps
and 6.5 ps past the 625 ps of the output budget, through the IF2 failure
(``head_fail``) that the hold suppresses and IF0's issue. The micro-op cache
read port settles at 329.5 ps. Hold is met at both corners (+27.9 ps at WC
and +24.6 ps at BC in both runs).

FTQ restaging
-------------

``make synth-hf_ftq`` was run on commit e1b3d29 (before) and after each
step of the FTQ restaging. Every run applies the port budget of the
architecture.

=========================  ===========  ===========  ===========  ===========  ===========
Figure                     e1b3d29      721b642      f447a7d      8fcd583      30af3c1
=========================  ===========  ===========  ===========  ===========  ===========
Cells                      96,213       97,758       111,756      112,303      108,315
Macros                     19           19           18           18           18
WC worst setup (ps)        -1,337.7     -1,124.3     -1,140.8     -929.5       -1,004.6
WC total setup (ps)        -437,819.6   -321,820.2   -326,807.3   -303,096.4   -313,394.7
WC worst hold (ps)         -14.9        34.2         37.8         37.8         -14.9
BC worst setup (ps)        -637.4       -541.7       -545.7       -489.2       -495.5
BC worst hold (ps)         -22.8        -12.0        -12.0        -12.0        -22.8
BC total hold (ps)         -26,641.4    -14,396.8    -13,706.9    -13,711.5    -26,040.4
=========================  ===========  ===========  ===========  ===========  ===========

The steps:

* 721b642: the training side moves into ``hf_ftq_train``, which presents
  the entry at the train pointer from a registered view loaded with the
  metadata, and the commit outputs leave a registered view of the entry at
  the next commit pointer. The prefetch offer is formed from the registered
  pointers and the takes of the cycle, which removes the only failing
  register endpoints of the first run (``pf_start_pc`` and the prefetch
  pointer, -941 ps from ``rd_ptr`` through the rewind and the clamps). The
  macro writes were registered in this step.
* f447a7d: the straddle transfers are kept in flops, and the view is loaded
  without the late commit port in its index (-13.0 ps before).
* 8fcd583: the rewound enqueue pointer is compared with the fetch pointer for
  each of its three sources in parallel, and the commit view holds the
  next line address.
* 30af3c1: the prediction metadata and the predecoded transfers are written
  into their macros in the port cycle again. The write register of 721b642
  drives the macro pins straight from a flop, whose clock-to-output at BC
  is shorter than the 50 ps hold time of the macros, so it misses hold by
  12.0 ps itself (1,150 endpoints) and would bring that miss into
  ``hf_ifu``, where the writers reach these pins through logic. The unit
  run's remaining hold misses (-22.8 ps) are these pins fed straight from
  ``f2_meta`` and ``pw_*`` under the 30 ps minimum input delay, as in the
  first run. No path from ``sw_*`` fails hold, which in run 5 missed by
  11.3 ps into the straddle macro.

The straddle flops cost about 12,000 cells against the macro. Every failing
setup endpoint of the last run is an output port reached from an input in
the same cycle, which the budget does not allow: the FTQ head with its
bypass from allocation (``fq_*``, -1,004.6 ps from ``rd_ptr``), the commit
outputs under a rewrite of the committing block (``cm_*``), the commit valid
from the backend port (``cm_valid``), the allocation pointer and the full
test under the rewind (``alloc_ptr``, ``alloc_ready``, ``bl_next_alloc``),
the read ports addressed by other units' pointers (``lk_*``, ``bl_*``,
``pe_*``, ``de_*``, ``ue_*``, ``un_*``) and ``tr_valid`` from
``pred_flush``. Removing them needs the registered fetch head (design
review, Registered fetch head, corrected plan) and read ports addressed one
cycle ahead by their readers.

Micro-op cache units
--------------------

The three micro-op cache units were synthesized alone with the unit budget
(``make synth-hf_uopc_cache``, ``make synth-hf_uopc_fill`` and
``make synth-hf_uopc_deliver``, WC setup), before the changes below on
commit 6c1af2d and after them on commit 82c7ce2:

====================================  ===========  ===========  ============================
Unit and figure                       Before       After        Worst path after
====================================  ===========  ===========  ============================
``hf_uopc_cache`` cells               105,921      78,600
``hf_uopc_cache`` WNS                 -1,870.5 ps  -1,635.5 ps  ``fill_va`` set bits to the
                                                                data macro write enable
``hf_uopc_cache`` failing endpoints   12,348       12,477
``hf_uopc_fill`` cells                60,845       57,735
``hf_uopc_fill`` WNS                  -482.0 ps    196.6 ps     Met, no failing endpoint
``hf_uopc_deliver`` cells             20,466       21,982
``hf_uopc_deliver`` WNS               -1,022.7 ps  -1,033.9 ps  ``f2_ptr`` to ``out_count``
====================================  ===========  ===========  ============================

The cell counts include the 78 data macros of ``hf_uopc_cache``.

* ``hf_uopc_cache`` numbered its 192 lines by set times six plus way, so
  every way of a lookup and of the victim search read its tag state through
  a 192-to-1 multiplexer. The lines are now numbered way first, and each way
  selects among its own 32 sets. The cell count fell by 27,321 and the
  worst slack improved by 235 ps. The worst path still runs from the set
  bits of the fill address through the 32-to-1 selects, the same-block
  compare and the victim choice to the write enables of the macros and of
  6,922 flops.
* ``hf_uopc_fill`` formed its write request from the redirect inputs, an
  input-to-output path. A block that a redirect of the write cycle names or
  discards is now dropped by the cache, which takes the redirect as an input
  to its write enables, so ``fill_valid`` leaves flops. The slot position of
  each lane is computed from the collector count and the lane number instead
  of a chain of increments.
* ``hf_uopc_deliver`` writes the micro-op queue in the cycle it reads the
  final end from F2 or the FTQ, so its queue outputs depend on inputs of the
  same cycle and cannot meet the unit budget. The kept count is encoded from
  the last kept slot rather than added up. The lines that end at a jump added
  1,516 cells and 11 ps.

The tag state stays in flops. The IF0 lookup compares the partial tags of
the block's set in the cycle its address arrives, and a one-read macro
would return them a cycle later, so moving it needs the lookup address one
cycle before IF0. The lookup outputs to ``hf_fetch`` are also paths from an
input to an output (``lk_pair_way`` has -901.5 ps of setup slack at the BC
corner), which the same
earlier address would remove.

Restaging of the micro-op cache units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The three units were synthesized alone again on commit e1b3d29 and after
the changes below (``make synth-hf_uopc_cache`` on commits 3bbb6fc, 0b98441,
ac4c1eb and 312e933, ``make synth-hf_uopc_deliver`` on commit 86c556d, ``make
synth-hf_uopc_fill`` on commit 312e933). The RTL of ``hf_uopc_deliver`` and
``hf_uopc_fill`` at e1b3d29 is that of 82c7ce2, so their before figures
are those of the table above. Figures are WC setup unless named, in ps:

=========================  ===========  ===========  ===========  ===========  ===========
Figure                     e1b3d29      3bbb6fc      0b98441      ac4c1eb      312e933
=========================  ===========  ===========  ===========  ===========  ===========
``hf_uopc_cache`` cells    79,680       82,108       79,595       70,132       70,956
Worst slack                -1,776.5     -1,478.8     -1,128.9     -1,119.9     -1,141.0
Total negative slack       -17,416,736  -3,263,846   -31,728      -10,726      -14,273
Worst slack, BC            -843.6       -890.4       -739.6       -736.2       -739.8
Worst hold slack, BC       -1.7         3.4          3.4          3.4          3.4
=========================  ===========  ===========  ===========  ===========  ===========

The worst path on e1b3d29 spent 1,843 ps driving the set bits of the fill
address from the input port into the 32-to-1 selects of the six ways' tag
state, before the same-block compare, the victim choice and the macro write
enables. The fill request is now registered in the cache and the fill is
done from the register in the next cycle, and the request register also
holds the set as a one-hot vector, the partial tag and the translation
context, so the tag state of the set is selected by AND-OR and ``priv`` and
``satp`` no longer reach the write enables. The read-filled flag compares
the ways read with the ways written, and the line select after the macros
is one-hot. A query of the netlists after the same electrical repair
(reset paths excluded) splits the worst WC slack by path class:

=========================  ================  ================  ================  ================
Path class                 3bbb6fc           0b98441           ac4c1eb           312e933
=========================  ================  ================  ================  ================
Flop to flop or macro      -202.7 (3,885)    +828.1            +845.9            +871.8
Input to flop or macro     -523.1 (11,128)   -194.5 (1)        -208.0 (1)        -298.8 (13)
Flop or macro to output    -232.5 (1,345)    -125.0 (1,387)    -107.8 (9)        -135.0 (10)
Input to output            -1,478.8 (11)     -1,128.9 (11)     -1,119.9 (11)     -1,141.0 (11)
=========================  ================  ================  ================  ================

On ac4c1eb the failing endpoints (in parentheses) are the nine outputs of
the IF0 lookup, whose compare of the partial tags runs from ``lk_va``,
``priv`` and ``satp`` to ``lk_hit`` and the ways in the same cycle, and the
read-filled flag, whose way compare followed the victim choice. The IF2
outputs formed from the macro read data meet. On 312e933 the way compare of
the read-filled flag moved to IF2, but its registers load on the set compare
of ``rd_set``, and the mapped netlist runs that input through the victim
choice into them (13 endpoints). Loading them on enables formed from flops
only is not done. Hold is met at WC in all five runs (+39.1 ps on 312e933). The lookup needs its address one
cycle before IF0, or its result registered in the cache with the IF1 choice
of ``hf_fetch`` made from that register. Both change the fetch pipeline and
are not built, and the tag state stays in flops until then. The one-hot line
select also removed 9,463 cells of way multiplexers.

``hf_uopc_deliver`` on 86c556d has 21,055 cells, a worst slack of -831.6 ps
(total -26,002.8 ps, against -1,033.9 and -50,351.8) and -406.7 ps at BC,
with hold met (+23.1 ps WC, +22.5 ps BC). Flop-to-flop paths have
+1,144.6 ps and input-to-flop paths +625.2 ps. Every failing endpoint is an
output reached from one of two input groups, which are the timing
exceptions of the unit:

========================  ==========  ========  ====================================
Inputs                    Worst (ps)  Failing   Reason
========================  ==========  ========  ====================================
``f2_*``                  -831.6      39        A block that keeps the first half of
                                                a straddling instruction is checked
                                                against the next block's F2 result in
                                                the cycle F2 writes it, which after a
                                                backend redirect is cycle 4, the
                                                delivery cycle of the 5-cycle target
``rd_*``, ``fence_hold``  -704.2      23        The drop and the fence clear ``pop``
                                                and ``fail`` in their own cycle,
                                                because fetch keeps its record of the
                                                last delivered block from ``pop``
========================  ==========  ========  ====================================

Flop-to-output paths fail only through the same cones (-473.4 ps from
``ptr_reg``, the pointer compared with ``f2_ptr`` and ``rd_ptr``).

``hf_uopc_fill`` registers the decoded lanes before collection, so the
decoders' outputs end at a register instead of running through the
collector choice, which failed by 543.1 ps in run 5. Alone on 312e933 it
has 63,935 cells (57,735 on 82c7ce2) and meets at both corners: +233.0 ps
at WC (+196.6 ps before), +436.0 ps at BC, hold +35.3 ps at WC and
+27.4 ps at BC. Its worst path now starts at the drop broadcast and ends at
a collector slot. The added cells are the 1,096 flops of the lane register
with their enables.

Prediction-side unit runs
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-hf_ghist`` was run on commit 6c1af2d and on the change that
registers the micro-BTB's history bits in ``hf_ghist`` and shifts them in the
next cycle (one shift of at most two bits a cycle in place of two), with the
budget constraints at the unit's ports:

=====================================  =============  =============
Figure (WC setup)                      6c1af2d        Bits registered
=====================================  =============  =============
Cells                                  61,871         55,156
Worst slack                            -655.7 ps      -649.7 ps
Total negative slack                   -217,914 ps    -225,373 ps
Failing endpoints                      371            371
Checkpoint macro (``u_ckpt``) slack    +629.9 ps      +681.1 ps
Hold, WC and BC                        met            met
=====================================  =============  =============

In both runs every failing endpoint is a fold output, and the worst path
runs from the ``ovr_valid`` input through the override shift to the fold
outputs. The budget gives a path from a unit input to a unit output no time,
so this path fails whatever its depth, and the report lists no register
endpoint among the worst paths. The registered bits save 6,715 cells.

The history was then restaged in three steps, each run with ``make
synth-hf_ghist``. Commit c336152 registers the override decision and the F2
block's history bits in ``hf_ghist`` at the end of F2, so the fold outputs
no longer depend on an input. Its worst path then ran from ``rec_pend_reg``
through a chain of seven buffers, which fan the select out to every fold
bit, into the fold outputs. Commit def699c applies a recovery from its
registers in the cycle after its arrival, with the commit copy or a cleared
state as the base, so the backend port reaches no history register, and
forms the fold base and shift count as one-hot registers a cycle ahead, one
copy per table. Commit 740cfe5 registers the inserted bits a cycle ahead as
well.

=====================================  ==========  ==========  ==========
Figure (WC setup unless named)         c336152     def699c     740cfe5
=====================================  ==========  ==========  ==========
Cells                                  55,477      54,022      53,608
Worst slack                            -143.7 ps   -1.0 ps     +49.0 ps
Total negative slack                   -37,933 ps  -2.0 ps     0
Failing endpoints                      371         2           0
Worst setup slack, BC                  +250.4 ps   +246.1 ps   +244.9 ps
Hold, WC and BC                        met         met         met
=====================================  ==========  ==========  ==========

``hf_ghist`` now meets the budget alone. The worst path of commit 740cfe5
starts at a select copy (``sel_ram_reg``) and passes the checkpoint base
select and the shift into ``fold_idx``.

``make synth-hf_ittage`` was run on commit e1b3d29 and on commit bdce6b0,
which selects the provider and alternate in F1 from the rows as read and
holds them for F2, and leaves the BTB base target, its choice over a missing
provider and its compare with the provider's target to ``hf_bpu_pred``:

=====================================  ==========  ==========
Figure (WC setup unless named)         e1b3d29     bdce6b0
=====================================  ==========  ==========
Cells                                  49,113      48,122
Macros                                 10          10
Worst slack                            -266.8 ps   +365.7 ps
Total negative slack                   -8,290 ps   0
Failing endpoints                      95          0
Worst setup slack, BC                  -129.7 ps   +503.1 ps
Hold, WC and BC                        met         met
=====================================  ==========  ==========

Every failing endpoint of the first run was an output reached from the
``resp_base`` input: the alternate flag of the metadata through the 47-bit
target compare (-266.8 ps) and the predicted target through its
multiplexer (-130.1 ps). The worst path of the second run runs from a
write-queue valid bit of a table bank to ``hold``.

``make synth-hf_ctl`` on commit 0eea86d, which answers a read from
registers loaded in the setup phase (STATUS from flops of the unit in the
access phase), gives 16,459 cells and a worst setup slack of +393.9 ps at
WC and +521.8 ps at BC, with hold met, against -91.8 ps on commit 9b426f6.
Its worst path now runs from the fence state to ``ic_nofill_all``.

``make synth-hf_bpu`` on commit 6c1af2d, before the changes to the return
stack, the history and F0, gave 383,735 cells and 61 macros, a worst setup
slack of -1,280.4 ps at WC (total -4.31 million ps) and -623.5 ps at BC,
with hold met at WC and -2.0 ps at BC. The worst path runs from the ``er_valid``
input through F0 to ``alloc_target``. Worst setup slack at WC by sub-unit
(``hf_units.txt``):

=============================  ==========  ==========
Sub-unit                       WC slack    Failing
=============================  ==========  ==========
(``hf_bpu`` own logic)         -1,280.4    335
``u_pred/u_tage/u_loop``       -620.8      2,936
``u_ras``                      -365.3      48
``u_ghist``                    -345.1      1,361
``u_pred/u_tage``              -306.1      11,264
``u_pred/u_ittage``            -231.8      3,347
``u_pred/u_tage/u_bim``        -105.0      290
``u_pred/u_btb``               -39.5       271
``u_f0``                       +332.0      0
``u_ubtb``                     +243.3      0
``u_pred``                     +242.6      0
=============================  ==========  ==========

The same run on the changed RTL was stopped unfinished after an hour of
synthesis on the shared machine, so there is no after figure for
``hf_bpu``, ``u_ras`` or ``u_f0``.

Early-redirect loop
-------------------

The worst path of build E (commit edc13f1) leaves the early-redirect
register of ``hf_uopc_deliver`` and reads the FTQ's final bit at the named
pointer (``lk_final``), which decides ``er_take`` in ``hf_bpu_redirect``.
``er_take`` then selected the broadcast pointer, the F2 stage of
``hf_bpu_pred`` compared its block with that pointer to form ``f2_valid``,
and the delivery stage compared ``f2_valid`` and the F2 prediction with its
straddle record before ``pop`` and ``fail``, which ``hf_fetch_issue`` and
``hf_lbuf`` use in the same cycle. The changes below keep every port's value
in every cycle and move the late signal to the end of each unit's logic:

* ``hf_bpu_redirect`` forms the broadcast of the registered backend
  redirect and the override (``rd_base_*``) without the early redirect, which
  can never be taken beside the registered one, and ``er_take`` selects last
  in ``rd_valid``, ``rd_ptr`` and the other broadcast fields.
* ``hf_bpu_pred`` compares the F2 pointer with the early-redirect pointer and
  with the rest of the broadcast apart, and ``er_take`` picks one of the two
  results for ``f2_valid``.
* ``hf_uopc_deliver`` forms its straddle check, ``pop`` and ``fail`` once
  with the F2 prediction of the next block and once with the registered one,
  and ``f2_valid`` selects between them at the outputs.

The unit runs of build E were made on commit 052e168 (before) and on
commit 3cae5ce (after), WC setup unless named. The figures from or to a
named port are the worst WC slack of the same netlists after the same
electrical repair, read by an OpenSTA query run through the flow's ``run``
step. That query is not part of the repository or of any make target. Every
unit input arrives at 625 ps in
these runs, so a path from an input to an output is negative however short
it is, and the gain shows as a shorter path behind the late input.

========================================  ==============  ==============
Figure                                    Before          After
========================================  ==============  ==============
``make synth-e-hf_uopc_deliver`` cells    13,705          14,606
Worst setup slack                         -821.6 ps       -701.5 ps
Total negative setup slack                -18,187.7 ps    -12,901.8 ps
Worst from ``f2_valid``                   -754.2 ps       -424.8 ps
Worst to ``pop``, to ``fail``             -762.4, -657.9  -646.0, -482.4
BC setup, hold WC and BC                  -394.6, met     -330.8, met
``make synth-e-hf_bpu_redirect`` cells    1,781           1,901
Worst setup slack                         -758.3 ps       -762.0 ps
Worst to ``rd_valid``                     -255.5 ps       -114.8 ps
Worst to ``rd_ptr``                       -344.5 ps       -313.8 ps
Worst from ``lk_final``                   -308.0 ps       -285.5 ps
``make synth-e-hf_bpu_pred`` cells        262,112         263,108
Worst setup slack                         -1,049.7 ps     -1,051.5 ps
Total negative setup slack                -350,245.2 ps   -222,108.5 ps
Early-redirect take to ``f2_valid``       -295.6 ps       -153.3 ps
Hold WC, BC                               +29.2, -1.5 ps  +32.2, +5.2 ps
========================================  ==============  ==============

In build P, ``make synth-hf_uopc_deliver`` on the same two commits gives
20,926 and 20,939 cells, a worst setup slack of -782.2 ps and -687.1 ps
(-26,949.4 ps and -23,939.0 ps total) and -381.6 ps and -327.5 ps at BC,
with hold met. The worst path moved from ``f2_ptr`` to ``rd_ptr``, as in E.
``make synth-hf_bpu_redirect`` gives 1,823 and 1,968 cells and a worst
setup slack of -724.2 ps and -752.8 ps, both on the backend port's path
to ``rec_cnt`` and ``rec_ptr``, which did not change. The worst path to
``rd_valid`` went from -262.9 ps to -145.5 ps and to ``rd_ptr`` from
-308.1 ps to -314.9 ps. ``hf_bpu_pred`` was not run for P.

Before the change the early-redirect take reached ``f2_valid`` of
``hf_bpu_pred`` through ``rd_ptr``, after it through ``rd_early``. The worst
paths of ``hf_bpu_redirect`` (``be_rd_offset`` to ``rec_ptr``) and of
``hf_bpu_pred`` (the F2 start register of ``hf_tage`` to ``ovr_fire``) are
not on the loop and did not change. The worst path of the delivery stage now
runs from ``rd_ptr`` through the drop compare of its own block to
``out_valid``. The hold figure of -1.5 ps at BC is that of the unchanged RTL.

The loop is not cut by these changes. Three parts of it remain. The FTQ
read of the final bit takes about 400 ps, because ``lk_ptr`` also selects
the start address and slots of the entry, and a read of its own needs a new
port of ``hf_ftq`` and ``hf_bpu``. ``f2_valid`` still drives about 32 loads
across ``hf_bpu_pred``, ``hf_ftq`` and ``hf_uopc_deliver`` from one gate.
``pop`` and ``fail`` are still used by ``hf_fetch_issue`` and ``hf_lbuf`` in
the same cycle, about 1,860 ps of the path of commit edc13f1, more than the
budget leaves after any output of the delivery stage.

Loop buffer of build E
----------------------

``hf_lbuf`` is run alone from the file list of build E with
``make synth-hf_lbuf``. ``syn/synth.mk`` names the modules of E
(``SYN_E_UNITS``) and passes ``HF_FILE_LIST=rtl/hf_ifu_e.f`` for them, and
``syn/config.mk`` turns the ``+define+`` lines of the list into Yosys
defines, so ``HF_BUILD_E`` reaches the run. The drop broadcast arrives at
1,000 ps, as at ``hf_uopc``. The slot banks are 6 x 84 bits, below the
macro limit, so they are flops. The runs, WC setup unless named (m is
million):

====================================  ============  ============  ============
Figure                                ef91f00       83f38eb       b8d3d53
====================================  ============  ============  ============
Cells                                 65,227        66,157        63,622
Flops                                                             7,573
Worst setup slack                     -312.7 ps     -224.5 ps     -265.4 ps
Total negative setup slack            -1.03 m ps    -8,873 ps     -265.4 ps
Failing endpoints                     4,064         295           1
Worst endpoint but ``lk_hit``         -312.7 ps     -77.3 ps      +126.3 ps
Worst setup slack, BC                 -108.3 ps     -110.4 ps     -122.9 ps
Hold, WC and BC                       met           met           met
====================================  ============  ============  ============

In the first run the late ``rd_valid`` decided whether a trigger started a
capture, and through it the slot that every lane of the second block of a
group was written to. In the second the redirect only abandons the capture
at the end of the cycle, and the slot writes are registered on their way to
the banks, but the slot of a lane still waited for the trigger decision of
the first block (``c_valid_reg`` to ``write_slot_reg``). Commit 8383935
made the slots a ring that every lane in C advances, so a lane's slot is a
function of one register and its lane number, and the write data load
whenever a capture can take the lanes. In b8d3d53 the next worst endpoint
is a ``cmp_uops`` output and the capture logic (``u_capture``) has
+321.0 ps.

The one failing endpoint of b8d3d53 is ``lk_hit``. The IF0 lookup compares
the FTQ head presented at the unit's inputs with record ``e`` and answers in
the same cycle, a path from an input to an output that the budget does not
allow (-265.4 ps from ``enable``, -225 ps to -238 ps from ``lk_va`` and
``lk_end`` in the other runs). The record side of the compare leaves flops
of ``hf_lbuf``. The path goes away only with the FTQ head one cycle ahead of
IF0 (design review cases T8, T9 and T16). The reset paths (-306.7 ps at WC,
-144.0 ps at BC) were left out of these figures.

The capture rules waited for ``lk_issue_lb`` through the supply rule, and
the outcome of the first block of a D1 group was the start state of the
second, so in the whole design the IF0 issue was followed by about
1,700 ps of capture logic. The drop broadcast entered the same chain
through the overflow-tail guards of the lanes. Commit 82bfde7 forms the
rules from flops for a cycle without and with an issue. Commit 30f8ecd adds
a case for a redirect that names both blocks of the D1 group, and commit
857ca4b one for a redirect that names only the second block, so that
``lk_issue_lb`` and the redirect only select outcomes (Build E document,
Timing). Without the last case a redirect that named the second block and
not the first could set the overflow tail, which the Build E document does
not allow (Cycle rules). ``make synth-e-hf_lbuf`` on d90e496 (before), on
30f8ecd and on 857ca4b gives the figures below, WC setup unless named. The
figures from a named input and between flops are the worst WC slack of the same netlists after the same
electrical repair, read by an OpenSTA query through the flow's ``run``
step. That query is not part of the repository. ``lk_issue_lb`` arrives at
625 ps and the drop broadcast at 1,000 ps.

========================================  ================  ================  ================
Figure                                    d90e496           30f8ecd           857ca4b
========================================  ================  ================  ================
Cells                                     77,690            86,150            90,903
Worst setup slack                         -1,090.2 ps       -526.5 ps         -561.4 ps
Total negative setup slack                -1.63 m ps        -0.54 m ps        -0.44 m ps
Failing endpoints                         2,490             1,793             1,793
From ``lk_issue_lb`` into ``u_capture``   -95.8 ps          +1,205.2 ps       +1,176.8 ps
From ``lk_issue_lb`` to other flops       -1.6 ps           +1,164.9 ps       +1,186.5 ps
From ``rd_valid``                         -1,090.2 ps       +361.2 ps         +348.9 ps
From ``rd_ptr``                           -815.6 ps         +539.7 ps         +446.5 ps
Flop to flop                              -422.7 ps         -526.5 ps         -561.4 ps
Worst setup slack, BC                     -170.7 ps         -174.6 ps         -162.8 ps
Hold, WC and BC                           met               met               met
========================================  ================  ================  ================

The logic behind ``lk_issue_lb`` went from about 1,720 ps to about 420 ps.
The worst path is now one between flops of ``hf_lbuf_capture``, from the
registered lanes of C through the rules of both blocks of the group to the
overflow tail (30f8ecd) or the end-of-supply event registers (857ca4b). It
was there before (-422.7 ps), hidden behind the drop broadcast. The two
blocks are still examined one after the other. The two cases of 30f8ecd
and their selects added about 100 ps to it, and the fourth case and the
second level of the redirect select another 35 ps. The one failing endpoint
at BC is ``lk_hit``, from ``lk_target``, a path from an input to an output.
The intermediate commit 82bfde7 gave 78,738 cells, -1,116.7 ps (from
``rd_all``) and +1,212.0 ps from ``lk_issue_lb`` into ``u_capture``.

Unit run of the corrector
-------------------------

``make synth-hf_tage_sc SYN_UNITS=hf_tage_sc`` was run on commit 1b8a556 and
on the change that writes the corrector rows one cycle after the update and
takes a row written in the read cycle from a register. The four tables map
onto macros in both runs.

====================================  ================  ================
Figure (WC unless named)              Commit 1b8a556    Registered write
====================================  ================  ================
Cells                                 9,727             11,259
Macros                                4                 4
Worst setup slack                     423.3 ps          426.4 ps
Worst hold slack                      23.2 ps           24.8 ps
Worst setup slack, BC                 555.9 ps          555.9 ps
Worst hold slack, BC                  -4.4 ps           -3.7 ps
Total negative hold slack, BC         -142.9 ps         -70.2 ps
====================================  ================  ================

The added cells are the write register and the bypassed rows, 225 flops
with their multiplexers. Setup is met with the budget applied at the
ports. The BC hold misses of both runs start at ``req_fold`` and pass one
XOR of the row hash before the macro read address, so they depend on the
30 ps minimum input delay and the ideal clock, not on the change.

Unit runs of the predictor arrays
---------------------------------

``make synth-hf_btb`` and ``make synth-hf_tage`` were run on main e658b6c,
whose arrays are single-port banks with write queues, and on commit
2207b2d, whose arrays have separate read and write ports (architecture,
section Global history and TAGE).

====================================  ============  ============  ============  ============
Figure                                BTB e658b6c   BTB 2207b2d   TAGE e658b6c  TAGE 2207b2d
====================================  ============  ============  ============  ============
Cells                                 50,517        48,027        144,223       116,567
Macros                                16            96            28            68
Worst setup slack                     -55.0 ps      +341.7 ps     -500.5 ps     -494.4 ps
Total negative setup slack            -55.0 ps      0             -24,790.7 ps  -9,427.7 ps
Worst hold slack                      +53.6 ps      +37.0 ps      +27.6 ps      +29.1 ps
Worst setup slack, BC                 -25.0 ps      +551.9 ps     -244.3 ps     -234.4 ps
Worst hold slack, BC                  +27.2 ps      +27.2 ps      -2.3 ps       -1.6 ps
====================================  ============  ============  ============  ============

The only failing path of the BTB on e658b6c ran from ``sweep_valid`` to
``upd_ready``, a port that is gone. The failing TAGE paths of both runs
start at the BTB slot offset input (``f2_slot_off``) and end at the loop
fields of the metadata (Unit runs of TAGE and the control unit, above), and
the BC hold misses of both are the corrector's read addresses from
``req_fold_idx``. No write pin of the new arrays appears among the hold
paths, so the write registers behind the sweep multiplexer meet the macros'
hold time. A first run of the BTB with the read address taken straight from
``req_pc`` gave -1,234.7 ps, because that input drove the address pins of
all 96 macros and a unit port cannot be buffered. The address now passes a
gate of the unit (``hf_btb``, ``hf_tage_bank``).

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
therefore stay in flops, arranged per table: the written row's flags are
cleared through a decoded index, the sweep's initialization writes clear them
(so they need no reset), and the read takes one flag per plane through a
512-to-1 multiplexer (256-to-1 in E). They cost about 6,750 cells per table.

The BTB valid bits (1,024 sets of 4 ways, 4,096 flops) sit exactly at the flop
limit and are read through a 1,024-to-1 multiplexer per way. They could move
into the BTB entries, written to zero by the sweep through the write port;
this has not been done.

Array enables
-------------

Every array is enabled only in a cycle that reads or writes it:

========================  ==================================================
Array                     Enabled by
========================  ==================================================
Micro-BTB match           A lookup (``lk_valid``); without one the match
                          vector and the read multiplexer stay at zero
BTB ways                  A read enables its set's 128-row group in the four
                          ways, a write that group in the one way it writes
Tagged, bimodal and       A read, a sweep write or a training write, each in
ITTAGE tables             the 128-row group of its row (one bimodal bank)
Icache tag and data       A fetch read (one data way when a way is
                          predicted) or a refill install
========================  ==================================================

Pipeline and write registers load only for a valid access: the F1 bypass
registers of the BTB and the tables load only when a read meets the write of
its row, and a write register loads only for an accepted update. These rules are checked by the bound assertions of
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

Fetch arrays and predecode as units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-units SYN_UNITS="hf_itlb hf_icache hf_pdec"`` on commit
b4b97d2 times the three units against the timing budget. In each, the worst
paths at WC run from an input to an output port in the same cycle, which the
budget does not allow. A query of the same netlists after the same electrical
repair finds every failing endpoint of ``hf_itlb`` (46) and ``hf_icache``
(274) at an output port. ``hf_pdec`` fails at 674 output ports and at 704
register endpoints, the worst of which (-154.9 ps) runs from ``fp_ptr``
through the straddle compare of the micro-op cache, the serial chain of
instruction starts across the window and the jump scan into
``er_target_reg``.

=============  ======  ===========  ===========  ==================================
Unit           Cells   WC setup     BC setup     Worst path
=============  ======  ===========  ===========  ==================================
``hf_itlb``    31,001  -1,320.7 ps  -823.8 ps    ``satp`` (1,000 ps) through the
                                                 entry compare to ``lk_ppn``
``hf_icache``  64,198  -684.5 ps    -329.0 ps    ``cmp_tag`` through the tag
                                                 compare to ``cmp_way``
``hf_pdec``    19,416  -1,741.4 ps  -848.8 ps    ``fp_ptr`` through the drop and
                                                 straddle checks to
                                                 ``pd_straddle_taken``
=============  ======  ===========  ===========  ==================================

Hold is met at both corners. ``hf_pdec`` sends its early redirect
(``er_*``) and its FTQ write-back (``pw_*``) from flops, while ``pd_*``,
``fp_ready`` and ``pe_ptr`` are formed from its inputs, and ``pd_valid`` and
``fp_ready`` also from the late drop broadcast.

Unit runs of the ITLB and the icache
------------------------------------

The runs of ``make synth-units SYN_UNITS="hf_itlb hf_icache hf_pdec"`` above
(commit b4b97d2, whose ITLB and icache RTL is that of e1b3d29) are the
starting figures. ``hf_itlb`` then got its answer registers and registered
walk report, and ``hf_icache`` its outputs from flops except the tag
compare, which is timed with the exception of the Constraints table.
``make synth-hf_itlb`` (WC unless named):

Figure                      b4b97d2       a25c117
Cells                       31,001        31,455
Worst setup slack           -1,320.7 ps   +135.0 ps
Total negative setup slack  not recorded  0
Failing endpoints           46            0
Worst setup slack, BC       -823.8 ps     +556.4 ps
Worst hold slack, WC / BC   met           +35.4 / +26.9 ps

The worst path of ``hf_itlb`` now runs from ``s_ptw_rsp_id`` (1,000 ps)
through the choice of the entry to fill into the entry registers. The
lookup answer leaves its registers at 108.7 ps.

``make synth-hf_icache`` on each step (WC setup unless named; 12 macros in
every run):

=========  ======  ===========  ============  ===========  ========  ============
Commit     Cells   Worst slack  Total         Failing      BC setup  Hold WC / BC
                   (ps)         negative      endpoints    (ps)      (ps)
                                slack (ps)
=========  ======  ===========  ============  ===========  ========  ============
b4b97d2    64,198  -684.5       not recorded  274          -329.0    met
d7e9e87    65,842  -486.0       -34,851.9     267          +88.2     +35.7 / +0.9
d418aa3    62,761  -207.5       -49,069.3     263          +166.7    +37.8 / +2.1
db0b638    63,071  -95.0        -19,045.5     not counted  +191.1    +32.8 / -0.7
4e9504f    62,329  -122.8       -22,719.2     not counted  +187.1    +38.5 / +2.1
7257a70    61,862  -116.1       -25,108.2     258          +155.5    +32.5 / +2.1
=========  ======  ===========  ============  ===========  ========  ============

The steps change the following:

* d7e9e87: the reread need, the wait outcome, the completion report and the
  events leave the compare or flops, and the run first applies the
  ``cmp_tag`` exception. The worst path became ``fl_way``, the install way
  chosen through the 256-to-1 selects of the set's valid and replacement
  bits behind the buffer number.
* d418aa3: the install way is chosen in the cycle of the last beat from the
  state that cycle leaves, the compared set's valid bits come from a
  register kept equal to the set's bits, and the buffer search encodes its
  one-hot matches with AND-OR selects.
* db0b638: the hit way and data of the arrays and of a held buffer are
  merged by OR (the checker asserts that the two agree), and ``cmp_wait``
  no longer waits for the hit. The held hit then still waited behind the
  buffering of the 256-bit held-data select, and the tag array address was
  one gate behind ``rd_set``, 0.7 ps short of the macro's hold time at BC.
* 4e9504f: one address per way for its three arrays, which meets hold.
* 7257a70: the held data is selected with a tag compare of its own in
  ``hf_icache``, apart from the held hit of ``hf_icache_mshr``, so the hit
  no longer waits for the select's fanout. ``cmp_hit`` and the other
  compare outputs meet the budget except ``cmp_reread`` (-16.6 ps),
  ``cmp_wait`` (-7.1 ps) and the 256 bits of ``cmp_data`` (-116.1 ps).

The remaining ``cmp_data`` path is the array hit itself: the tag array
returns its word at 218 ps, the compare ends at 413 ps, the hit of each read
way is buffered for 256 loads by 559 ps, and the final OR of four array ways
and the held data takes until 741 ps. The runs of db0b638 and 4e9504f
differ only in the array addresses, and their worst slacks by 27.8 ps, which
is the variation of the area mapping, since it is not driven by the port
budget.

Decode and predecode unit runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decode side was synthesized alone with the budget at the unit ports
after the changes below, on commit 3ce1adc, with
``make synth-hf_uopc_ibuf SYN_UNITS=hf_uopc_ibuf`` and
``make synth-hf_pdec SYN_UNITS=hf_pdec``. The before figures are the runs
given above: ``hf_uopc_ibuf`` on the decode restaging change and ``hf_pdec``
on commit b4b97d2. The drop broadcast (``rd_valid``, ``rd_all``,
``rd_keep``, ``rd_flush_self``) arrives at 1,000 ps in every run, except
the before run of ``hf_uopc_ibuf`` (625 ps); it comes straight from the
ports of ``hf_uopc``.

================================  ============  ===========  ==============================
Run and figure (WC unless named)  Before        After        Worst path after
================================  ============  ===========  ==============================
``hf_uopc_ibuf`` cells            32,821        30,965
``hf_uopc_ibuf`` worst setup      -653.0 ps     +495.2 ps    ``pd_end`` through the lane
                                                             select to ``d1_tval_next_reg``
``hf_uopc_ibuf`` total negative   not recorded  0
``hf_uopc_ibuf`` BC setup, hold   not recorded  +575.2 ps,
                                                +26.9 ps
``hf_pdec`` cells                 19,416        32,135
``hf_pdec`` worst setup           -1,741.4 ps   -705.7 ps    ``rd_keep`` to ``fp_ready``
``hf_pdec`` total negative        not recorded  -1,535.9 ps
``hf_pdec`` failing endpoints     1,378         8            ``fp_ready`` and seven bits of
                                                             ``pe_ptr``
``hf_pdec`` register endpoints    -154.9 ps     +353.0 ps    ``fp_data`` through the starts
                                                             and early-redirect checks to
                                                             ``hold_end_reg``
``hf_pdec`` BC setup, hold        -848.8 ps,    -533.0 ps,
                                  met           +26.9 ps
================================  ============  ===========  ==============================

``make synth-hf_uopc SYN_UNITS=hf_uopc`` was run on commit e1b3d29 and on
commit 3ce1adc, with the worst setup slack at WC per sub-unit
(``hf_units.txt``):

==================================  =================  =================
Figure (WC unless named)            Commit e1b3d29     Commit 3ce1adc
==================================  =================  =================
Cells, macros                       268,192, 78        266,767, 78
Worst setup slack                   -1,505.7 ps        -1,501.0 ps
Total negative setup slack          -16.35 million     -13.35 million
Hold WC, BC                         +40.7, +11.2 ps    +40.9, +10.5 ps
Setup BC                            -882.7 ps          -903.3 ps
``hf_uopc`` own logic and decoders  -1,459.8 ps (69)   -1,501.0 ps (85)
``u_ibuf``                          -654.7 ps (826)    +471.5 ps (0)
``u_queue``                         -268.8 ps (4,365)  -102.2 ps (1,157)
``u_fill``                          -170.4 ps          -148.1 ps
``u_cache``                         -1,505.7 ps        -1,289.2 ps
``u_deliver``                       +291.0 ps          +246.6 ps
==================================  =================  =================

The failing endpoints of ``hf_uopc``'s own level are its lookup outputs
(``uc_lk_*``), reached from ``priv`` through the partial-tag compare of
``hf_uopc_cache``. No path of the decoders fails. The worst queue path of
the first run starts at ``f2_ptr`` and passes the delivery stage's final-end
gating before the queue's valid bits, because the delivery stage writes the
queue from inputs of the same cycle. The queue now meets the redirect in its
input lanes. The worst queue path of the second run was not read, and the
queue alone was not run again.

The register-endpoint figure of ``hf_pdec`` is the worst slack with the
output ports set false, read from the same netlist after the same
electrical repair. The changes:

* Predecode passes every block from a record register (``pd_*``), loaded
  at the end of IF3, and D0 reads the record as the youngest block of a
  three-entry instruction buffer (Fetch units, section Predecode record). No
  block reaches any stage in another cycle: the top-level tests
  ``lat_ic_straddle``, ``lat_ic_full``, ``lat_uc_straddle``, ``lat_uc_hit``,
  ``straddle_loop``, ``sv39_gen_7``, ``runoff_straddle_sv39``,
  ``override_lag``, ``way_cost`` and ``way_cost_off`` run in the same
  number of cycles on commit e1b3d29 and on commit 75d7c8b.
* Predecode forms the instruction starts by a parallel prefix over the 16
  parcels, for the block start and for parcel 1 after a straddle, before
  the straddle compare selects one. Its serial chain of starts was the
  worst register path. It finds the window's first direct jump without the
  prediction and compares every parcel's target with the predicted one.
* Predecode also registers the rank of every parcel among the block's
  starts (``pd_rank``), so D0 places the instructions of the record and of
  every entry by a compare. The rank of the record, formed in the buffer by
  a ripple of 16 adders, left ``hf_uopc_ibuf`` at -176.1 ps.
* The instruction buffer's lane data registers load on the queue credit
  alone, and the late redirect reaches only valid bits. ``pd_ready`` and
  ``empty`` leave flops of their own: from the valid bits, ``empty`` sat at
  the end of a chain of 16 buffers that the electrical repair built for the
  D0 selects (-402.2 ps).
* The micro-op queue compares the entries written in a cycle with the
  redirect in their input lanes, before a rotator of their own, so that the
  late valid bits of the delivery stage meet the redirect only at the end.

``hf_pdec`` still fails at ``fp_ready``, which depends on the FTQ's
``pe_final``, on ``pd_ready`` and on the drop broadcast, and at ``pe_ptr``,
which selects ``fp_ptr`` unless a block waits for its straddle. Both are
paths from an input to an output. Taking them off needs the FTQ read for
predecode one cycle ahead of IF3, which changes ``hf_fetch`` and ``hf_ftq``.

Unit runs with the reset paths
------------------------------

The units whose use of ``rst_n`` was taken out of their selects and enables
were run alone on main d711311 and on commit 6ffdae8, both with the timing
script that includes the reset paths. Figures are the worst slack in ps,
then the reset columns of the summary row (setup / hold):

===================  =======  ========  =======  ========  =======  ================  ===============
Run                  Commit   WC setup  WC hold  BC setup  BC hold  Reset WC          Reset BC
===================  =======  ========  =======  ========  =======  ================  ===============
``synth-hf_ctl``     d711311  393.9     27.9     521.8     24.5     554.4 / 64.4      591.4 / 36.8
``synth-hf_ctl``     6ffdae8  393.9     27.9     521.8     24.5     531.1 / 48.8      579.7 / 28.5
``synth-hf_bpu``     d711311  -1,907.6  37.2     -907.6    5.2      -1,907.6 / 237.2  -907.6 / 144.4
``synth-hf_bpu``     6ffdae8  -1,480.9  35.4     -717.5    5.1      463.7 / 229.1     1,085.3 / 140.9
``synth-hf_fetch``   d711311  -1,001.1  27.9     -672.4    24.6     -418.8 / 59.1     -197.8 / 41.3
``synth-hf_fetch``   6ffdae8  -978.0    27.9     -662.7    24.6     434.1 / 56.2      534.2 / 39.2
``synth-e-hf_lbuf``  d711311  -562.0    24.0     -152.3    22.6     -262.7 / 44.3     -125.2 / 32.7
``synth-e-hf_lbuf``  6ffdae8  -573.4    24.0     -149.5    22.6     1,337.8 / 40.9    1,487.0 / 31.8
===================  =======  ========  =======  ========  =======  ================  ===============

On main the worst reset paths ran from ``rst_n`` through the redirect merge,
F0 and the micro-BTB to ``alloc_target`` (``hf_bpu``), through the IF0 issue
to ``uc_lk_issue_lb`` (``hf_fetch``) and into ``lk_hit`` (``hf_lbuf``). Now
every reset path meets at both corners. The worst ones end at
``s_fence_ready`` (``hf_ctl``), at ``m_axi_arvalid`` (``hf_fetch``), at a
``context_reg`` flop (``hf_lbuf``) and at the BTB valid bits (``hf_bpu``).
Yosys folds the reset of the BTB valid bits into their write enables, so
that path passes the set decode of ``hf_btb``. The return stack entries are
mapped the same way. The negative figures left are paths from an input to
an output or from the late drop broadcast, which the budget of a unit run
does not allow: ``er_valid`` to ``alloc_target`` (``hf_bpu``),
``rd_flush_self`` to ``uc_lk_issue_lb`` (``hf_fetch``), ``rd_valid`` to the
end-of-supply event registers and ``lk_target`` to ``lk_hit``
(``hf_lbuf``). ``hf_ifu`` was not run.

Loop-predictor lookup in F1
---------------------------

On main d90e496 the worst path of build P ran from the F2 block start in
``hf_tage`` through the 32 tag compares of the loop predictor, the final
direction, the F2 target of ``hf_bpu_pred``, the straddle check of
``hf_uopc_deliver`` with the F2 prediction, its ``pop`` and ``fail``, and
``hf_fetch_issue`` into the issue slot of the fetch buffer. Commit 3ce8e40
compares the tags with the block in F1, keeps the equality of the
speculative and trip counts in a register formed for each outcome of the
step, and forms the target, end and return address of each BTB slot in
``hf_bpu_pred`` ahead of the direction (architecture, Prediction pipeline).
The arrival time in ps at the first cell of each unit on the worst path into
the fetch buffer, in the two whole-design runs:

==========================  ==============  ==============
Unit on the path            main d90e496    run 9
==========================  ==============  ==============
``hf_tage_loop``            101             92
``hf_tage``                 804             695
``hf_bpu_pred``             1,072           937
``hf_uopc_deliver``         1,576           1,351
``hf_fetch``                2,237           1,999
``hf_fetch_issue``          2,422           2,184
fetch buffer                2,621           2,383
Endpoint (slack)            3,226 (-984.1)  2,988 (-745.9)
==========================  ==============  ==============

In run 9 the path starts at the F2 valid bit of ``hf_tage`` rather than at
the block start. It still passes six units in one cycle. The part from
the F2 inputs of ``hf_uopc_deliver`` to the queue write is the stated
exception of design review case U1, but the part from ``pop`` and ``fail``
through ``hf_fetch`` and ``hf_fetch_issue`` into the fetch buffer is covered
by no exception and breaks the rule that no path passes more than two units.

The units were also run alone against the budget, on main d90e496 and on
commit 3ce8e40 (WC setup, ps):

========================================  ============  ============
Figure                                    d90e496       3ce8e40
========================================  ============  ============
``make synth-hf_bpu_pred``, worst         -1,103.5      -834.9
``make synth-hf_bpu_pred``, total         -271,131      -257,346
``hf_bpu_pred`` ``f2_target``             -893.7        -641.6
``make synth-hf_tage``, worst             -494.4        -591.4
``hf_tage`` ``resp_final``                -423.5        -300.4
``hf_tage`` register endpoints            +102.5        +77.2
========================================  ============  ============

The port figures are the worst slack into that port, timed on the netlist
of the same run. Every failing endpoint of these unit runs is an output, as
before. The worst path of ``hf_tage`` alone still runs
from the ``f2_slot_off`` input to the loop fields of the metadata, a path
from an input to an output that the budget allows no time and that got
97 ps longer with the entry encode of the allocated entry. The worst path
of ``hf_bpu_pred`` alone now starts at the allocation flags of the loop
predictor and ends at ``ovr_fire``.

Units alone on main 8f99ea3 and after restaging
-----------------------------------------------

The units below were synthesized alone against the unit budget of the
Constraints table, on main 8f99ea3 and on the commit that restaged them.
Every change keeps the value of each port in every cycle. Run is the make
target, so ``synth-hf_ftq`` is ``make synth-hf_ftq`` on build P and
``synth-e-hf_ftq`` the same unit on build E. WC and BC are the worst setup
slack in ps at each corner, Failing is the number of failing setup endpoints
at WC, and the cell count includes the macros. An empty cell was not
recorded. Hold is met at both corners unless named. The commits were merged
afterwards, and the merged RTL was not run unit by unit again. Build P's
``hf_ifu`` was not synthesized on these commits.

Micro-op cache path
~~~~~~~~~~~~~~~~~~~

The after figures of ``hf_uopc_cache`` are from commit cafec3a, the others
from commit 3fb63e7.

===============================  =======  =======  ========  ========  =======  ======  =======  =======
Run                              Cells    Cells    WC        WC        BC       BC      Failing  Failing
                                 8f99ea3  after    8f99ea3   after     8f99ea3  after   8f99ea3  after
===============================  =======  =======  ========  ========  =======  ======  =======  =======
``synth-hf_uopc_cache``          71,099   70,436   -2,372.4  -1,147.8  -952.3   -741.2  11,138   11
``synth-hf_uopc_queue``          60,890   67,527   -309.3    +233.7    +174.0   +437.9  4        0
``synth-e-hf_uopc_queue``        33,945   37,926   -295.3    +301.0    +180.7   +467.6           0
``synth-hf_uopc_ibuf``           31,278   31,370   -240.4    +373.8    -116.8   +504.3  15       0
``synth-e-hf_uopc_ibuf``         12,851   12,783   -212.0    +375.7    -102.7   +504.3  15       0
``synth-hf_uopc_deliver``        19,554   20,376   -658.2    -672.7    -313.9   -316.0  110      39
``synth-e-hf_uopc_deliver``      14,304   14,860   -709.2    -708.6    -336.1   -337.4  51       24
``synth-e-hf_uopc_write_queue``  31,899   31,653   -620.4    -648.9    -302.7   -317.0  1,116    1,116
``synth-hf_uopc``                260,903  268,959  -2,347.7  -2,441.2  -943.7   -975.8
===============================  =======  =======  ========  ========  =======  ======  =======  =======

* ``hf_uopc_cache`` keeps the fill's victim choice one-hot from the ways
  read to the tag and macro write enables. Each way's macros take a read
  address gated by that way's read enable, and the macro write address comes
  from a register that feeds nothing else. On 8f99ea3 the ``rd_set`` input
  drove the set compare and the address pins of all 78 data macros on one
  unbuffered net (Electrical repair below). The total negative slack went
  from -10,625,671 ps to -11,032 ps, and hold stays at +33.8 ps at WC and
  +3.4 ps at BC.
* ``hf_uopc_queue`` registers the group shown to rename a cycle ahead, as the
  run of surviving entries followed by the written lanes, and picks the
  credit after the writes by the last valid lane.
* ``hf_uopc_ibuf`` drives D0's view from flops of its own. In build E the
  write queue takes ``pd_valid`` and ``pd_ptr`` itself.
* ``hf_uopc_deliver`` adds the write-back targets before their register,
  which removes the 71 failing paths to ``uw_slot_target``, and takes the
  48-bit F2 target compare last in the leave decision. A Yosys equivalence
  proof (``equiv_make``, ``equiv_simple``, ``equiv_induct``) shows the second
  change keeps the unit's behaviour. The total negative slack of build P
  went from -36,611 ps to -22,364.8 ps.
* ``hf_uopc`` selects the queue's input data by D1's lanes in build P, as
  build E already did, so the stage's ``pop`` reaches only the valid bits.

The delivery-stage and write-queue runs were made before commit 4ebc973,
which gives their drop broadcast (``rd_valid``, ``rd_all``, ``rd_keep``,
``rd_flush_self``) 1,000 ps, as at the other receivers inside ``hf_uopc``.
They were not run again after it.

``hf_uopc_fill`` did not change. ``make synth-hf_uopc_fill`` gives 63,243
cells, +116.9 ps at WC and +383.6 ps at BC, with hold +35.3 ps at WC and
+27.4 ps at BC.

Commit 3fb63e7 does not contain cafec3a, so the worst path of
``make synth-hf_uopc`` there is still the one of 8f99ea3, from
``uc_rd_set`` through the unbuffered set net into the fill event
(``events[1]``). Inside that run ``u_queue`` meets with +146.0 ps (-62.0 ps
and 35 failing endpoints on 8f99ea3), ``u_deliver`` has +530.6 ps and
``u_ibuf`` +406.5 ps. ``hf_uopc`` was not run on a commit that holds both
changes.

The endpoints left fail on paths from a unit input to a unit output:

* ``hf_uopc_cache``: the IF0 lookup outputs ``lk_hit``, ``lk_way``,
  ``lk_pair`` and ``lk_pair_way`` (-1,147.8 ps from ``lk_va``, ``priv`` and
  ``satp``), the IF2 tag check ``cmp_ok`` (-993.0 ps) and ``cmp_skip``
  (-162.6 ps) from ``cmp_va``, ``priv`` and ``satp``, and the fill event
  ``ev_fill`` (-647.5 ps from ``rd_valid``). ``ev_fill`` also fails by
  939.2 ps from the cache's own request registers, because the victim choice
  and the fill decision do not settle by 625 ps. That part is a path from
  flops to an output, which the budget allows and which still misses.
* ``hf_uopc_deliver``: the F2 inputs and the drop broadcast to ``pop``,
  ``fail`` and ``out_valid`` (design review case U1).
* ``hf_uopc_write_queue``: the write outputs from the ``queue_count`` input.
* ``hf_uopc``: ``rd_keep`` to ``uc_pop`` (-870.6 ps), ``uc_fail``,
  ``uc_delivered`` and the hit event, and two ports wired straight from an
  input (``ue_ptr``, -63.5 ps, and the invalidate event, -48.9 ps).

FTQ
~~~

The after figures are from commit 74444fb.

==================  =======  =======  =======  ======  =======  ======  =======  =======
Run                 Cells    Cells    WC       WC      BC       BC      Failing  Failing
                    8f99ea3  after    8f99ea3  after   8f99ea3  after   8f99ea3  after
==================  =======  =======  =======  ======  =======  ======  =======  =======
``synth-hf_ftq``    109,322  106,896  -881.4   -875.9  -495.4   -456.3  543      543
``synth-e-hf_ftq``  107,561  105,510  -988.1   -957.0  -501.6   -458.5  533      533
==================  =======  =======  =======  ======  =======  ======  =======  =======

The return address of a rewritten commit is formed beside that of the commit
view and selected last, the commit valid takes a hold match formed
beforehand, the backend lookup compares the entry after ``bl_ptr`` with each
rewind source apart, and the entry after the delivery stage's is read from
rotated rows. The old and new ``hf_ftq`` were run in lockstep on random
inputs for 400,000 cycles with three seeds in each build, with no output
differing. That script is not in the repository.

Every failing endpoint in both builds is an output of ``hf_ftq`` reached from
its inputs (the worst is ``rd_ptr`` to ``fq_target``), and ``hf_ftq_train``
meets setup inside the run by 105 ps or more. Hold fails in both runs and
both builds by 14.9 ps at WC and 22.8 ps at BC. The write data of the
training macros come straight from the ``f2_meta`` and ``pw_slot_*`` inputs,
whose minimum input delay of 30 ps is shorter than the 50 ps hold time of
the macros.

Fetch units
~~~~~~~~~~~

The after figures are from commit 6e8d590. The after cells, BC figures and
failing endpoints of the sub-unit runs are read from the reports of those
runs.

===========================  =======  =======  ========  ========  =======  ======  =======  =======
Run                          Cells    Cells    WC        WC        BC       BC      Failing  Failing
                             8f99ea3  after    8f99ea3   after     8f99ea3  after   8f99ea3  after
===========================  =======  =======  ========  ========  =======  ======  =======  =======
``synth-hf_fetch``           125,095  127,859  -948.7    -895.2    -649.8   -627.6  112      112
``synth-e-hf_fetch``         104,864  104,884  -1,082.2  -1,041.2  -715.1   -701.3  116      116
``synth-hf_fetch_buffer``             5,759    -360.6    +144.2    -171.3   +392.3  1        0
``synth-e-hf_fetch_buffer``           6,347    -304.9    +140.1             +388.8  1        0
``synth-hf_prefetch``        578      562      -81.5     +229.8    -37.8    +440.2           0
``synth-hf_fetch_issue``              2,212    -518.5    -540.1             -259.6           133
``synth-e-hf_fetch_issue``            3,639    -681.3    -637.5             -311.2           140
``synth-hf_fetch_track``              35,610   -576.5    -576.8             -276.8           15
``synth-e-hf_fetch_track``            23,363   -543.8    -552.4             -267.1           16
===========================  =======  =======  ========  ========  =======  ======  =======  =======

``hf_fetch_if2``, ``hf_fetch_waypred`` and ``hf_fetch_outq`` have the same
RTL on both commits:

============================  ======  ======  ======  =======
Run                           Cells   WC      BC      Failing
============================  ======  ======  ======  =======
``synth-hf_fetch_if2``        313     -326.2  -155.0  16
``synth-e-hf_fetch_if2``      317     -325.6  -157.0  17
``synth-hf_fetch_waypred``    22,531  -567.7  -274.4  5
``synth-e-hf_fetch_waypred``  11,929  -542.7  -259.0  5
``synth-hf_fetch_outq``       1,644   +262.7  +452.0  0
============================  ======  ======  ======  =======

* The fetch buffer forms its head, count and issue slot for each IF0 outcome
  and for a replay, and ``issue_fb``, ``issue_new`` and ``replay_now`` pick
  one at the end. The IF2 copies are formed from the IF1 and the IF2 slot
  and picked by ``if2_load``. Yosys equivalence proofs on every register and
  output, in both builds, show the module unchanged under the rule, kept by
  ``hf_fetch_issue``, that no two of ``replay_now``, ``issue_fb`` and
  ``issue_new`` are high together.
* ``hf_fetch_issue`` finds the override's buffered block from its own copy of
  the slot pointers (24 flops in build E, none in P), so the fetch buffer no
  longer has an output reached from ``ovr_ptr``.
* ``hf_prefetch`` drives ``cmp_probe`` from its flop, and ``hf_fetch`` ANDs
  the ITLB answer into the icache's ``cmp_valid``, which the icache sees
  unchanged in every cycle.

Every register endpoint of ``hf_fetch`` meets in both builds. The failing
endpoints are outputs reached from inputs: the IF0 selection and lookup
(``uc_lk_*``, worst ``rd_flush_self`` to ``uc_lk_issue``), ``fq_ready``,
``uc_take``, ``uc_rd_valid`` and in build E the convert, drop, keep and
rejoin flags. The worst paths of the sub-unit runs also run from an input
to an output.

Prediction side
~~~~~~~~~~~~~~~

The after figures are from commit 03afb06.

====================  =======  =======  ========  ======  =======  ======  =======  =======
Run                   Cells    Cells    WC        WC      BC       BC      Failing  Failing
                      8f99ea3  after    8f99ea3   after   8f99ea3  after   8f99ea3  after
====================  =======  =======  ========  ======  =======  ======  =======  =======
``synth-hf_bpu``      318,251  321,407  -1,468.3  -840.4  -702.4   -593.9  3,304    235
``synth-e-hf_bpu``    211,472  215,591  -1,436.2  -886.3  -689.4   -589.6           231
``synth-hf_tage``     119,808  123,864  -591.4    -558.6  -284.8   -270.6           26
``synth-e-hf_tage``            78,081             -526.9           -255.0           24
``synth-hf_ghist``    54,668   54,247   +64.8     +76.6            +250.4           0
``synth-e-hf_ghist``           14,046             +81.0            +252.7           0
====================  =======  =======  ========  ======  =======  ======  =======  =======

Hold of ``make synth-hf_bpu`` was +35.5 ps at WC and +5.5 ps at BC on
8f99ea3 and is +34.5 ps and +5.1 ps after. In build E the BC hold went from
-3.4 ps to +5.5 ps, and that of ``make synth-hf_tage`` from -1.6 ps to
+4.7 ps. The other units were run on 03afb06 only. The E columns are from
``make synth-e-<unit>``, and an empty E cell was not run:

===================  ======  ======  ======  ======  =======  =======  =======  =============================================
Unit                 Cells   WC      WC      BC      BC hold  BC hold  Failing  Worst path
                                     E                        E
===================  ======  ======  ======  ======  =======  =======  =======  =============================================
``hf_btb``           47,798  +382.2  +369.8  +552.0  +27.2    +27.2    0
``hf_ras``           36,667  +369.9          +504.6  +27.3             0
``hf_ittage``        17,401  +451.2          +546.5  +9.2              0
``hf_bpu_sweep``     454     +301.0          +472.6  +27.3             0
``hf_tage_bim``      1,248   +198.9          +309.4  +19.4             0
``hf_tage_table``    5,685   +261.6  +300.8  +335.7  +0.2     +3.7     0
``hf_tage_sc``       11,376  +380.5  +340.6  +555.9  -3.9     -4.4     0        ``req_valid`` to the macro read enable (hold)
``hf_bpu_f0``        2,034   -911.6  -894.6  -625.0  +27.4    +27.4    278      ``satp`` to ``issue_rec``
``hf_bpu_redirect``  1,977   -765.4  -771.1  -564.5  +25.5    +25.0    144      ``be_rd_rvc`` to ``rec_ptr``
``hf_tage_loop``     43,391  -901.4  -852.6  -431.1  +34.2    +34.2    86       ``req_pc`` to ``resp_meta``
``hf_tage_train``    2,063   -610.8  -619.9  -293.7  +31.7    +31.7    31       ``upd_idx`` to ``wr_row``
``hf_ubtb``          31,373  -613.3  -646.6  -295.8  +40.2    +36.8    67       ``lk_pc`` to ``lk_hit``
===================  ======  ======  ======  ======  =======  =======  =======  =============================================

* ``hf_bpu_f0`` starts the micro-BTB lookup, the mode and the stack top from
  the override without the early redirect (``ovr_base_win``), so the early
  redirect no longer reaches the micro-BTB compare, the read requests or the
  array addresses.
* ``hf_tage_loop`` gates its lookup results with the request valid at the
  end, decides an allocation from the recorded hit and forms every value of
  the speculative count from registers, so training and allocation only
  select.
* ``hf_bpu_pred`` compares a trained slot's end for each instruction size
  apart.
* ``hf_btb`` gates each way's write address on its own, ``hf_ghist`` its
  checkpoint write address with the write enable and ``hf_tage_sc`` its read
  address with the request. One gate drove the address pins of all 96 BTB
  macros before.

The new F0 differs from the old one in one case. In a cycle that takes an
early redirect while an override is pending, F0 now looks up the override
target, which allocates nothing. The micro-BTB array reads counted by
``make test-top`` rise by one in some runs, and the loop-buffer hit count of
``bare_br_hash`` and ``smc_btb_sv39`` in build E differs by one. Verdicts
and cycle counts are unchanged.

Inside ``make synth-hf_bpu`` and ``make synth-e-hf_bpu`` every sub-unit meets
setup at WC. The failing endpoints are ports of ``hf_bpu``, reached from its
inputs (``satp`` to ``alloc_target``, -840.4 ps) or from registers inside
it (``rd_flush_self`` of the redirect merge to ``alloc_target``, -838.0 ps
in build P and the worst path in build E). The latter are paths from flops
to an output, which the budget allows and which still miss. Alone,
``hf_bpu_f0``, ``hf_bpu_redirect``, ``hf_tage_loop``, ``hf_tage_train``
(combinational) and ``hf_ubtb`` fail only on paths from an input to an
output, and ``hf_tage`` fails only on 26 outputs, all reached from
``f2_slot_off`` (the worst into the loop fields of ``resp_meta``).
``hf_ubtb`` answers ``lk_hit`` from ``lk_pc`` in the cycle of the lookup,
which is the one-cycle micro-BTB loop.

``hf_tage_select`` cannot be timed alone. It is combinational and has no
``rst_n``, and ``syn/timing.tcl`` stops with "no timed path from rst_n".

Predecode, loop buffer and fetch arrays
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop-buffer figures after are from commit 514a234.
``make synth-e-hf_lbuf`` failed at 1,301 endpoints of ``hf_lbuf`` and 555
of its capture module on 8f99ea3, and fails at 57 and 95 after.

=========================  =======  =======  ========  ========  =======  ======  =======  =======
Run                        Cells    Cells    WC        WC        BC       BC      Failing  Failing
                           8f99ea3  after    8f99ea3   after     8f99ea3  after   8f99ea3  after
=========================  =======  =======  ========  ========  =======  ======  =======  =======
``synth-e-hf_lbuf``        113,619  103,779  -1,141.4  -1,142.5  -554.5   -555.4  1,856    152
``synth-hf_lbuf_capture``  67,947   58,121   -2,241.6  -1,436.4  -801.9   -693.0  1,440    271
=========================  =======  =======  ========  ========  =======  ======  =======  =======

The capture module forms the segment facts of a D1 group in D1 and registers
them with the lanes, compares every lane's exit with the body, bar, hold,
outer and candidate registers and with the earlier lanes before the lane
select, and loads the open block's fields with every group of lanes. Its
worst path between flops went from -833.7 ps to -87.1 ps, from
``head_reg`` through the start compare and the rules of both segments into
``ovf_tail_reg`` and ``ovf_head_reg``. These are its 95 failing endpoints
inside ``hf_lbuf``, paths between flops that still miss. Alone its worst
path runs from ``head_reg`` to its ``body_done`` output. The 57 endpoints of
``hf_lbuf`` are the IF0 lookup outputs (``lk_hit``, ``lk_start``,
``lk_rec_*``, ``lk_index``) reached from the fetch head and
``convert_target`` in the same cycle.

``hf_pdec``, ``hf_icache``, ``hf_itlb`` and ``hf_ctl`` have the same RTL on
8f99ea3 and after. Their runs on 8f99ea3:

=====================  ======  ======  ======  =======  ====================================================
Run                    Cells   WC      BC      Failing  Worst path
=====================  ======  ======  ======  =======  ====================================================
``synth-hf_pdec``      32,379  -690.9  -525.5  8        ``rd_keep`` to ``fp_ready``
``synth-e-hf_pdec``    16,719  -689.8  -524.2  8        ``rd_keep`` to ``fp_ready``
``synth-hf_icache``    56,620  -104.4          264      ``cmp_tag`` or the tag array to ``cmp_*``
``synth-e-hf_icache``  45,821  -143.5  +173.2  129      ``rd_set_reg`` through the tag array to ``cmp_data``
``synth-hf_itlb``      31,055  +116.8  +556.4  0        ``s_ptw_rsp_id`` to the entry registers
``synth-hf_ctl``       17,065  +393.9  +521.8  0        ``fence_state_reg`` to ``ic_nofill_all``
``synth-e-hf_ctl``     19,486  +393.9  +521.8  0        ``fence_state_reg`` to ``ic_nofill_all``
=====================  ======  ======  ======  =======  ====================================================

The failing endpoints of ``hf_pdec`` are ``fp_ready`` and seven bits of
``pe_ptr`` (-125.2 ps from ``fp_ptr``), outputs reached from inputs. Those of
``hf_icache`` are its compare outputs. The paths from ``cmp_tag`` are
outputs reached from an input, but the paths from the tag array and its
address register end at an output from flops and macros, which the budget
allows, and they miss.

Failing endpoints left
~~~~~~~~~~~~~~~~~~~~~~

Nearly every failing endpoint left in these runs is a unit output reached
from a unit input in the same cycle. The budget gives such a path no time,
so it fails whatever its depth, and only a change of the cycle in which a
port is driven or used can remove it. Plans for these changes were reviewed
(Design review, section Port-timing plans for the unit budget), and none is
built. The paths from flops that still miss are ``ev_fill`` of
``hf_uopc_cache``, the outputs of ``hf_bpu`` from the redirect merge, the
capture module of ``hf_lbuf`` and the compare outputs of ``hf_icache`` from
the tag array.

Electrical repair
~~~~~~~~~~~~~~~~~

The timing step's ``repair_design`` inserts no buffers on the unplaced
netlist. In ``make synth-hf_uopc_cache`` on cafec3a it finds 45 slew and
5 capacitance violations and resizes 16 gates, with no buffer added. A net
that drives many macro pins is therefore timed unbuffered. On 8f99ea3 the
``rd_set`` input of ``hf_uopc_cache`` drove 78 macro address pins besides
the set compare, and the net alone cost 1,252.7 ps. The changes of
``hf_uopc_cache`` and ``hf_btb`` above give each such group of macro pins a
gate of its own.

Hold at BC
~~~~~~~~~~

Two units miss hold alone. ``hf_ftq`` misses by 22.8 ps at BC (14.9 ps at
WC) on the write data of its training macros, and ``hf_tage_sc`` by 3.9 ps
in build P and 4.4 ps in build E, on the path from ``req_valid`` straight to
the read enable of its macros. Both run from a unit input, at the 30 ps
minimum input delay, to macro pins through little or no logic, and the hold
time of the FTQ's macros is 50 ps.

Limitations
-----------

The timing run sees pin capacitances only. No wire load or parasitic
estimate is applied, so the slack figures are optimistic by the wire delay of
the placed design, and the hold figures assume an ideal clock. No placement and routing target
exists, and the synthesized netlist is not simulated. A full ``make synth``
runs ``hf_ifu`` and eight units and takes several hours on a shared machine.
