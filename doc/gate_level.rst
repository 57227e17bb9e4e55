Gate-level simulation
=====================

The synthesized netlist of ``hf_ifu`` of each build is simulated twice. Icarus
Verilog runs it from unknown state with the platform's cell models, to show
that every control output is known once reset has been applied. Verilator runs
one program of the top-level suite on it, with the scoreboard, to show that the
netlist fetches and decodes as the RTL does. Both checks belong to a release and
read the netlists of ``make synth``, so they are not part of the per-landing CI.

Running the checks
------------------

==================  ==============================================================
Target              Runs
==================  ==============================================================
``gate-reset``      ``gate-reset-p`` and ``gate-reset-e``
``gate-reset-<b>``  The reset check on the netlist of build ``<b>`` (``p`` or ``e``)
``gate-top``        ``gate-top-p`` and ``gate-top-e``
``gate-top-<b>``    The cell check, the Verilator build and the top-level program on the
                    netlist of build ``<b>``
==================  ==============================================================

The netlists are read from the results of the synthesis runs:

=====  ====================================================  ==========================
Build  Netlist                                               Written by
=====  ====================================================  ==========================
P      ``build/syn/results/asap7/hf_ifu/base/1_2_yosys.v``   ``make synth-hf_ifu``
E      ``build/syn/results/asap7/hf_ifu/e/1_2_yosys.v``      ``make synth-e-hf_ifu``
=====  ====================================================  ==========================

A missing netlist fails its target. The targets never start a synthesis
themselves, because ``hf_ifu`` of build P takes 18 GB to synthesize. Every other
output is written below ``build/gate/<b>/``. ``GATE_TIMEOUT`` (seconds, default
3600) bounds each simulation and ``GATE_JOBS`` (default 4) sets the Verilator
build jobs.

Macros
------

Both simulations use the behavioural models of the fakeram and fakeregfile
macros in ``dv/ram/hf_fakeram_models.v``, which the RAM tests also use. Their
pins follow the macros' Liberty files. Icarus reports a port of a different
width as a warning, and the reset target fails on any such warning.

Reset check
-----------

``dv/gate/tb_gate_reset.sv`` drives every input of ``hf_ifu`` to a known idle
value: machine mode with Bare translation, ``reset_pc`` 0x8000_0040, rename
always ready, ``ARREADY`` and the walker's ready high and no response on either
channel. No register, net or array cell is initialized, so every flop and
every macro row starts at X. ``rst_n`` is held low for one rising edge, the
minimum that the reset rules of the interface specification allow
(``+reset_cycles=N`` changes it). The outputs are sampled one time unit before
every rising edge, for 1,200 cycles after reset (``+after_cycles=N``), which
covers the 1,024-cycle predictor sweep and the start of fetch.

===================  =======================  ================================
Output               While ``rst_n`` is low   After reset
===================  =======================  ================================
``m_uop_valid``      0                        0 or 1 in every lane
``m_axi_arvalid``    0                        0 or 1; when 1, ``ARID`` and
                                              ``ARADDR`` known, attributes as
                                              specified, address 64-byte aligned
``m_axi_rready``     0 or 1                   1
``m_ptw_req_valid``  0                        0 or 1; when 1, id and page known
``s_fence_ready``    0                        0 or 1
``s_apb_pready``     0                        0 or 1; 1 in each access phase
``s_apb_pslverr``    0 or 1                   0 or 1; 0 with ``PRDATA`` 0
                                              outside the access phase
===================  =======================  ================================

In the cycle before the first rising edge only the five outputs that the
interface requires low during reset are checked, because a flop that drives
an output directly cannot be known before it is clocked. The check also reads
ID in the first cycle after reset, STATUS[0] as 1 during the sweep and as 0
after it, and requires an AR burst for the line of ``reset_pc`` after the
sweep. The run prints ``PASS gate_reset`` only when no check failed.
``+reset_cycles=0`` leaves reset out and must fail.

Top-level program on the netlist
--------------------------------

Verilator does not read the platform's cell models, whose flops are
user-defined primitives. Yosys reads the WC Liberty files of the standard cells
(``read_liberty -ignore_miss_func``) and writes each cell's Liberty function as a
Verilog module, which takes the place of the cell model. Before the build,
``dv/gate/cell_check.py`` compares the Liberty function of every cell type that
the netlist uses with the platform's Verilog model of the cell in Icarus: every
input vector of a combinational cell and 256 random clocked steps of a flop. A
cell without a Liberty function, or a single differing output, fails the
target.

The netlist keeps the module hierarchy of the hierarchical synthesis (81
modules in build E). Flattened onto the Liberty functions and read whole, the E
netlist took Verilator 10.8 GB before it was stopped, still before
elaboration. It is therefore built as a library of its own
(``--lib-create hf_ifu_gatelib``) with ``--hierarchical``, in which every
submodule of the netlist is verilated in a run of its own
(``dv/gate/gate.vlt``). ``dv/gate/split_netlist.py`` writes every module of the
netlist and every Liberty cell to a file of its own name, found through
Verilator's ``-y`` search, and renames the top module ``hf_ifu_netlist``. The
library is built without the testbench, because Verilator refuses a
hierarchical block beside the testbench's timing controls. The testbench is
then built against the library's wrapper module. The C++ of the netlist is
compiled without optimization.

``dv/gate/hf_ifu_gate.sv`` places the library under the module name
``hf_ifu`` that ``tb_top`` instantiates. ``tb_top`` reads a few signals inside
the RTL hierarchy, which the wrapper holds at zero. They are used by the
redirect-latency, block-rate and micro-op cache runs, so only a plain program
run is valid on the netlist. The program is ``fp_amo`` as run by
``bare_fp_amo`` of the top-level suite, with the seed of that run (11 for P,
137 for E). It passes when the scoreboard has matched every micro-op against
the trace and no port rule of ``tb_top`` or of the AXI and walker models failed.

The following testbench parts need the RTL hierarchy and are left out:

=============================  ==================================================
Left out                       Reason
=============================  ==================================================
Bound checkers of the units    Bound to RTL modules and their internal signals,
                               which the netlist does not contain
Predictor monitors             Compare internal predictor state with the
                               transaction-level model
Power monitor                  Counts array enables inside the units
Loop-buffer monitor (E)        Runs the loop-buffer model on internal signals,
                               only its package is kept
=============================  ==================================================

The checkers are the ``hf_*_checker.sv`` files of ``TOP_CHECKERS`` and
``TOP_E_CHECKERS`` in ``dv/top/tests.mk``, the monitors are ``dv/pred/*_mon.sv``,
``dv/top/hf_power_mon.sv`` and ``dv/top/hf_tb_lbuf_mon.sv``. What remains is
``tb_top`` with its port assertions, the backend model and scoreboard, and the
AXI and walker models with their own protocol checks.

The predictor models therefore report no checks on the netlist, and the
figures that the top-level suite takes from them are not measured here.

Results
-------

The netlist of build E was synthesized by ``make synth-e-hf_ifu`` from commit
8f99ea3 and holds 677,517 cell and module instances, 172 of them macros
(140 ``fakeregfile_128x64``, 20 ``fakeregfile_64x64``, 8 ``fakeram7_256x256``
and 4 ``fakeram7_256x32``). No netlist of build P was available when these
runs were made, so ``gate-reset-p`` and ``gate-top-p`` have not been run.

==================  =====  ==================================================  ============
Target              Build  Result                                              Time, memory
==================  =====  ==================================================  ============
``gate-reset-e``    E      Passed. Every control output known from the first   5.7 min,
                           edge, 5 AR requests, one of them for the line of    7.0 GB
                           ``reset_pc``, STATUS and ID read as specified
``gate-top-e``      E      Not completed, see below
``gate-reset-p``    P      Not run, no netlist
``gate-top-p``      P      Not run, no netlist
==================  =====  ==================================================  ============

``gate-reset-e`` was run on commit 10346c3 of these files, whose reset check is
unchanged since. Its time covers the Icarus compile and the simulation, and its
memory is the peak resident size, which is the compile's. The cell check passed
on the 68 cell types of the E netlist (910 vectors).

The same testbench, run once by hand on the RTL of build E in Verilator from
random initial state, also made 5 AR requests. The E netlist run by hand with
``+reset_cycles=0`` (``vvp -n build/gate/e/reset.vvp +reset_cycles=0``) failed
as it must, with 3,608 errors: ``m_uop_valid``, ``m_axi_arvalid`` and
``m_ptw_req_valid`` stayed unknown for all 1,200 cycles. That simulation alone
took 4.2 minutes and 2.6 GB.

``gate-top-e`` did not complete in the session that wrote these targets. The
cell check passed, and the library build of the E netlist with
``GATE_JOBS=3`` was still verilating its blocks when the session ended: its
planning run held 6.4 GB throughout, and each block run took about 4 GB and
about a minute and a half, because every block run parses the whole netlist.
No figure of the program on the netlist exists yet, so the top-level test on a
synthesized netlist is not shown to pass for either build.
