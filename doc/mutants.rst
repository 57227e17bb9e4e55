Mutation testing
================

The unit testbenches are checked against planted faults. A mutant is a
one-line change to one RTL line, such as an inverted condition or a constant
flipped from ``1'b1`` to ``1'b0``. The mutants are deliberate test bugs. Each
one is applied to a copy of the tree under ``build/mutants/<id>/`` and never
to ``rtl/`` itself. The unit's test target is then run in the copy, and the
mutant counts as killed when that target fails.

The mutants are kept in ``dv/mutants/table.tsv``. The first draw gave 30 rows,
half of them on control lines. The table is drawn once by
``dv/mutants/draw.py`` and committed before any mutant is run. Later draws
only append rows. A row is removed only when it does not build or when its
line is gone from the RTL.

Table
-----

The table is tab-separated. Lines starting with ``#`` are comments, and the
first of them states that the rows are deliberate test bugs. The draw
command that generated a group of rows is recorded in a comment as well.

=======  ======================================================================
Column   Contents
=======  ======================================================================
id       Row name (``m01``, ``m02`` and so on), never reused
unit     RTL unit of the file
file     RTL file, relative to the repository root
line     Line number at the time of the draw
class    ``control`` or ``data``
old      Original line text without leading and trailing blanks
new      Mutated line text without leading and trailing blanks
test     Make target that is expected to kill the mutant
joined   ``yes`` once the row is part of CI, otherwise ``no``
=======  ======================================================================

Results are not kept in the table. Every run writes them to
``build/mutants/results.tsv``.

Units and test targets
----------------------

====================================  ======================================
Files                                 Unit and test target
====================================  ======================================
``hf_tage*.v``                        hf_tage, ``test-tage``
``hf_ghist*.v``                       hf_ghist, ``test-ghist``
``hf_ftq.v``                          hf_ftq, ``test-ftq``
``hf_ras.v``                          hf_ras, ``test-ras``
``hf_ctl.v``                          hf_ctl, ``test-ctl``
``hf_bpu*.v``                         hf_bpu, ``test-bpu``
``hf_btb.v``                          hf_btb, ``test-btb``
``hf_ubtb.v``                         hf_ubtb, ``test-ubtb``
``hf_fetch*.v``                       hf_fetch, ``test-fetch``
``hf_icache.v``                       hf_icache, ``test-icache``
``hf_itlb.v``                         hf_itlb, ``test-itlb``
``hf_pdec.v``                         hf_pdec, ``test-dec``
``hf_uopc*.v``                        hf_uopc, ``test-dec``
``hf_ifu.v``                          hf_ifu, ``test-top``
``hf_lbuf*.v``                        hf_lbuf, ``test-lbuf``
====================================  ======================================

``draw.py`` has no entry for the loop buffer. Its rows are therefore drawn with ``--target test-lbuf``, and a row in
``hf_lbuf_capture.v``, which ``draw.py`` names after its file, is given the
unit hf_lbuf in the table.

A row may name a narrower target than its unit's when that target runs the
testbench that kills it, and another unit's target when that is the fastest
one that kills it. Rows m13 to m16 (``hf_ghist``) name ``test-ghist-smoke``,
the testbench of ``hf_ghist`` alone, and rows m18 and m19 (``hf_itlb``) name
``test-fetch``, whose testbench contains the ITLB, because ``test-ghist``
and ``test-itlb`` run for minutes with a mutant in place. ``test-bpu-stub`` builds and runs only the
``tb_bpu`` build with the timing stubs of ``test-bpu``, and
``test-dec-decode`` and ``test-dec-pdec`` run the ``tb_decode`` and
``tb_pdec`` builds of ``test-dec``. ``test-lbuf-exits`` and
``test-lbuf-random`` run the single tests ``exits`` and ``random`` of
``test-lbuf`` on its build, with the seed and arguments that ``test-lbuf``
gives them. ``test-lbuf`` stops each test after 300 s of wall-clock time,
and a test stopped that way fails the target without a verdict. The single
tests have no such limit, so that a hang ends at the cycle watchdog or at the
runner's limit and is never taken for a kill. These targets are defined in
``dv/mutants/tests.mk`` and are not part of ``make test`` on their own.
A row can also name one top-level run as ``test-top-<name>`` (defined in
``dv/top/tests.mk``), which fails unless the run's log holds its ``PASS``
line and exit status 0.

The RAM wrappers in ``rtl/ram/`` are not drawn from by default.

Candidate lines
---------------

A line is a candidate when it holds an ``if`` or ``case`` condition or an
assignment. A net declaration with an initial value (``wire x = a & b;``)
counts as an assignment. The following lines are never drawn:

* declarations without a value, parameters and local parameters
* comments, blank lines and lines holding only ``begin``, ``end``, ``else``
  or a case label
* module port lists and instance port connections
* compiler directives and every line between ```ifdef`` or ```ifndef`` and
  its ```endif``, because those lines are not compiled in every build
* ``for`` loop headers, ``always`` and ``initial`` lines and system task calls
* lines containing a tab

A line is a control line when it is part of an ``if`` or ``case`` condition,
or when it assigns a state, valid, ready, enable or pointer signal. The
assigned name is split at underscores and digits, and the line is a control
line when one of the words is ``state``, ``st``, ``fsm``, ``valid``, ``vld``,
``v``, ``ready``, ``rdy``, ``en``, ``enable``, ``we``, ``wen``, ``re``,
``ren``, ``ptr``, ``head`` or ``tail``. Every other line is a data line. A
statement continued over several lines takes the class of its first line.

Operators
---------

The operators are tried in this fixed order:

===  ===========  ==================================================================
No.  Name         Change
===  ===========  ==================================================================
0    invert       ``if (c)`` becomes ``if (!(c))``, and ``if (!c)`` becomes ``if (c)``;
                  on other lines the first ``!`` is removed
1    eq           The first ``==`` becomes ``!=``, or the reverse
2    logic        The first ``&&`` becomes ``||``, or the reverse
3    less         The first comparison ``<`` becomes ``<=``, or the reverse
4    const        The first ``1'b1`` becomes ``1'b0``, or the reverse
5    offset       The first ``+ 1`` or ``- 1`` outside a bit select becomes
                  ``+ 2`` or ``- 2`` (a sized constant becomes ``N'd2``)
6    ternary      The two results of the first ``?:`` are swapped
7    stuck        The right-hand side of an assignment to a one-bit signal
                  becomes ``1'b0``
===  ===========  ==================================================================

On an assignment line the operators act on the right-hand side only, so a
non-blocking ``<=`` is never taken for a comparison.

Drawing
-------

The candidate lines of all files are listed in file and line order and
shuffled by ``shuf`` with a fixed ``--random-source``. The source is a byte
stream derived from the seed by SHA-256, so the same seed and the same RTL
always give the same table. A second ``shuf`` call on the same source gives
one operator offset for every line. For each line in shuffled order, the
operators are tried from the line's offset onward, wrapping after operator 7,
and the first one that changes the line is kept. The mutated file must pass
``verilator --lint-only`` on its own module with no error and no warning that
the original file does not have, otherwise the next operator is tried. A line
where no operator applies is skipped, which redraws it. Lines are taken until
each class has its half of the count. A line already in the table is never
drawn again.

The table is drawn with::

   dv/mutants/draw.py --seed <seed> --count 30

Rows for units whose tests already pass can be marked as joined with
``--joined hf_ras,hf_ctl``. Further rows are appended by a later call with a
new seed. The options ``--table``, ``--files``, ``--target`` and
``--lint-flags`` select another table, other files, one target for every row
and extra lint arguments (``-v dv/ram/hf_fakeram_models.v`` for the RAM
wrappers).

Running
-------

``make mutants`` runs every row. ``make test-mutants`` runs the rows marked as
joined and is part of ``make test``. Single rows are run with
``dv/mutants/run.sh m03 m17``. Every target of the selected rows is first run
on an unmutated copy, and a mutant run is only classified when that baseline
passes. The wall-clock limit of a run is 3,600 s. It can be changed with
``--timeout`` or ``MUT_TIMEOUT``, and for the baseline alone with
``MUT_BASE_TIMEOUT``.

Baselines and rows run in parallel, up to ``--jobs`` (or ``MUT_JOBS``) at a
time, each in its own copy with its own build folder. Both make targets use
two jobs, which ``MUT_CI_JOBS`` changes. ``MUT_OUT`` moves the copies and the
result file away from ``build/mutants``. When a row is classified, its copy
is deleted except for its log (``build/mutants/<id>/run.log``), because the
copies with their builds would take several gigabytes. At the end the runner
prints the wall-clock time and the processor time of the baselines and of
the rows.

Nearly all of a row's cost is the C++ compilation of its Verilator model, so
a row does not build from nothing. ``--build-map`` (``MUT_BUILD_MAP`` in
``dv/mutants/tests.mk``) names the build folder of each target's testbench,
and a row copies that folder from its baseline before the mutation is
applied. The mutated file is then newer than the model, which is verilated
and compiled again, while the Verilator runtime library is reused. Every
model built by the runner is compiled without optimization
(``OPT_FAST=-O0``), because the unit tests run for seconds and their
compilation takes a minute. When ``ccache`` (Debian package ``ccache``) is
installed, the runner compiles through it with its cache in
``build/mutants/ccache``, so the rows of one testbench share the objects of
every model file that their mutations leave unchanged. A copy compiles its
model file by file, where the unit targets of the tree compile most models in
two groups of files (``UNIT_VFLAGS`` in the ``Makefile``), because a group
that holds the mutated module would miss the cache as a whole. Without
``ccache`` every row compiles its whole model, and the runner says so.

The runner looks for the old text at the recorded line. When the RTL has
moved, the nearest line with the same text is used and the move is noted in
the result.

===========  =================================================================
Result       Meaning
===========  =================================================================
killed       The target failed, through a checker, an assertion or the
             testbench's cycle watchdog
survived     The target passed with the mutant in place
invalid      The copy did not build (a Verilator or C++ error)
timeout      The wall-clock limit ran out, which is not a kill
gone         The old text is no longer in the file
unchanged    The mutated copy is identical to the original
unchecked    The target failed on the unmutated copy, so nothing is concluded
equivalent   Survived, and recorded as proven equivalent
waived       Survived, and waived with a reason
===========  =================================================================

The runner and ``make test-mutants`` fail unless every row run is killed,
equivalent or waived. The result file has the columns id, unit, test, result,
seconds, cpu (processor seconds of the target and its children) and
detail. For a kill, the detail is the watchdog message or else the last
failure line of the testbench. A testbench watchdog must end the simulation
with ``$fatal``, because Verilator exits with status 0 after ``$finish(1)``.

The copies share one set of test programs in ``build/mutants/progs`` and
the baseline copies in ``build/mutants/base``. A lock therefore stops a second
runner while one is active.

Survivors
---------

A survivor gets a new or stronger test, or is shown to be equivalent to the
original with ``eqy`` or ``mcy``. Both cases are entered in
``dv/mutants/waivers.tsv``, one tab-separated line per row with the id, the
kind (``equivalent`` or ``waived``) and the reason. For an equivalent row the
reason names the proof script. The runner reads this file but does not run
the proofs. At most two rows can be waived.

Joining CI
----------

A unit's rows are set to ``joined`` in the change in which the unit's own
tests first pass. From then on they run in ``make test`` and every one of
them must be killed, equivalent or waived.

Every unit with rows in the table passes its own tests, and every row
except m32 is joined. Row m32 is killed only by a top-level run, whose
build of the whole design is too slow for ``make test``, so it runs in
``make mutants``.
``make test-mutants`` depends on the unit targets ``test-bpu``,
``test-ctl``, ``test-dec``, ``test-fetch``, ``test-ftq``,
``test-ghist-smoke``, ``test-icache`` and ``test-lbuf``. They run in the tree
first and stand for the baselines, so the runner copies and builds only the
mutants (``--base-passed``). ``test-bpu-stub``, ``test-dec-decode`` and
``test-dec-pdec`` count as passed with ``test-bpu`` and ``test-dec``, of
which they are single builds, and ``test-lbuf-exits`` and
``test-lbuf-random`` count as passed with ``test-lbuf``, of which they are
single tests. ``make mutants`` builds its own baselines.

Results
-------

The rows were run with ``dv/mutants/run.sh --jobs 2`` in three groups,
because the RTL changed during the work: state A is the first RTL with
``hf_bpu`` split into several files, state B has the rewritten training
handshake of ``hf_bpu_pred.v``, and state C adds the instruction prefetcher
and the icache miss-buffer file. Every baseline passed. The processor time is
that of the mutant's build and run.

=====  ==========  ===============  ==========  =====  =====
Row    Unit        Test             Result      CPU s  RTL
=====  ==========  ===============  ==========  =====  =====
m01    hf_bpu      test-bpu-stub    killed      67     B
m03    hf_bpu      test-bpu         waived      303    A
m05    hf_bpu      test-bpu-stub    killed      67     B
m06    hf_ctl      test-ctl         killed      33     C
m08    hf_fetch    test-fetch       killed      63     C
m09    hf_fetch    test-fetch       survived    60     C
m10    hf_fetch    test-fetch       killed      52     C
m12    hf_ftq      test-ftq         killed      215    C
m18    hf_itlb     test-itlb        killed      166    C
m19    hf_itlb     test-itlb        killed      169    C
m27    hf_uopc     test-dec-decode  killed      82     B
m28    hf_uopc     test-dec-decode  killed      79     B
m29    hf_uopc     test-dec-pdec    survived    76     B
m30    hf_uopc     test-dec-pdec    survived    79     B
m32    hf_bpu      test-top-        killed      171    D
                   bare_dispatch
m33    hf_uopc     test-dec-pdec    killed      77     B
m34    hf_bpu      test-bpu-stub    killed      63     B
m35    hf_uopc     test-dec-decode  killed      95     B
=====  ==========  ===============  ==========  =====  =====

Row m31 (``test-ftq``, killed in state C) was removed from the table, because
its line, the hit-way valid of the entry after the train pointer in
``hf_ftq.v``, is gone since that hit way is registered in the training view.

Rows m03 and m32 survived ``test-bpu-stub`` in the earlier runs and were
waived, because the return flag and the indirect flag of a micro-BTB entry
then had no effect at the ``hf_bpu`` ports. Both waivers are removed.

Row m32 sets the indirect flag of every block that hits in the micro-BTB,
so every such block reads the ITTAGE tables. The block record then agrees
with the reads, and the power checker of the prediction arrays
(``dv/tage/hf_pred_power_checker.sv``) did not see the fault while it
checked the reads against that record alone. The checker now also keeps
the micro-BTB lookup of every FTQ entry from its allocation and checks the
TAGE and ITTAGE reads of the issued block against it. ``bare_dispatch``,
whose jump tables give blocks both with and without indirect jumps, kills
the row through that assertion (``a_no_itt_read_lookup_free``). State D is
commit e2e7688, on which the row ran, and its baseline passed in 396 s.

The return flag now selects the return-stack top as the next start at F0
(interface specification, section Micro-BTB), and the waiver of m03 is
removed. Row m03, at line 204 of ``hf_bpu_pred.v``, was run alone with
``dv/mutants/run.sh --build-map "test-bpu-stub=bpu/stub" m03`` and killed by
``test-bpu-stub``: ``return_micro_btb`` in ``tb_bpu`` calls one function
from two places, and without the flag every return is overridden at F2.

The final run of ``.ci/run`` on the merged design before that change ran
every joined row: 23 were killed, m17 was counted equivalent by its proof
file, m03 and m32 were waived, and m20 (``hf_pdec.v``, a conditional branch decoded as not a
branch) survived ``test-dec-pdec``. Rows m09, m29 and m30 survived as well
and were not joined.

The four survivors got new test cases and are killed:

=====  ===================  ============================================================
Row    Test                 Case that kills it
=====  ===================  ============================================================
m09    ``test-fetch``       ``bad_address_bare`` and ``bad_address_sv39``: blocks with an
                            invalid start address among valid ones. The mutant loads the
                            fault of a new block into the other fetch-buffer entries.
m20    ``test-dec-pdec``    The branch write-back of every block is compared with a
                            reference predecode, and random paths end blocks at taken
                            conditional branches, which the mutant turns into early
                            redirects.
m29    ``test-dec-pdec``    A block cut by an early redirect reaches rename five cycles
                            after predecode passes it, against the four that the redirect
                            budget leaves (IF3 in cycle 4, rename by cycle 8).
m30    ``test-dec-pdec``    Random paths put short taken blocks with more code after the
                            exit into one decode group, and the mutant delivers that code.
=====  ===================  ============================================================

These rows were run with ``dv/mutants/run.sh`` after the fetch and decode
split (``hf_fetch_buffer.v``): m09 at line 255 of ``hf_fetch_buffer.v``, m20
at line 94 of ``hf_pdec.v``, and m29 and m30 at lines 143 and 180 of
``hf_uopc_ibuf.v``.

Rows m13 to m16 (``hf_ghist``), m20 to m23 (``hf_pdec``), m25 and m26
(``hf_uopc_decode.v``) and m17 (``hf_icache``) were not run in this round for
lack of time. Their files are the same in states B and C except
``hf_icache.v``. They were killed by ``test-ghist`` and ``test-dec`` on the
RTL before state A, and m17 was proven equivalent with ``dv/mutants/m17.eqy``
on that RTL, which was not repeated. Rows m25 and m26 now name
``test-dec-decode``, which has not yet been shown to kill them.

Rows m02, m04, m07, m11 and m24 were removed because their lines are gone.
Rows m32 to m35 replace m02, m04, m07 and m24 (seeds ``husum-ifu-3`` and
``husum-ifu-4``, one control and one data row each). Row m04 was killed by
the ``tb_bpu`` watchdog in state A before its line was rewritten.

The new tests behind the ``hf_bpu`` kills are ``return_target``,
``training_back_to_back`` and ``first_taken_slot`` in ``tb_bpu``. The
watchdog of ``tb_bpu`` and ``tb_btb`` used to end with ``$finish(1)``, so a
hang passed ``test-bpu``, which is why m04 survived before.

Rows m14, m29, m30 and m33 were removed after the restaging for the timing
budget, because ``make test-mutants`` on the merged design (commit 116b1d5)
found their lines gone: the commit head advance of ``hf_ghist.v``, the
head-final and next-end lines of ``hf_uopc_ibuf.v`` and the head advance of
``hf_uopc_queue.v`` were rewritten. In that run the other 23 joined rows
were killed and m17 was counted equivalent by its proof file.

Rows m40 to m43 replace them (seed ``husum-ifu-6``, drawn from the history
and instruction-buffer and queue files, all four landing in ``hf_uopc_ibuf.v``
and ``hf_uopc_queue.v``). They were run with ``dv/mutants/run.sh --jobs 2
--base-passed test-dec m40 m41 m42 m43`` and all four were killed by the
``tb_pdec`` build of ``test-dec``, three by the micro-op queue checker and m41
by the micro-op stream, so they name ``test-dec-pdec``.

The last ``.ci/run`` on the landed design ran every joined row: 30 were
killed, m17 was counted equivalent by its proof file and m37 was waived.

CI time
~~~~~~~

``make test-mutants`` was run with two jobs on the shared 8-core machine
while other builds ran (load average 10 to 13). The unit targets that stand
for the baselines run in ``make test`` anyway and are not counted.

============================================  ==========  ==================
Rows                                          Wall clock  Processor time
============================================  ==========  ==================
Whole model built with ``-Os`` (earlier run,  not kept    about 2,000 s in
22 of 27 rows measured)                                   22 rows
Baseline build copied, ``-O0``                not kept    2,620 s in 30 rows
Baseline build copied, ``-O0``, ccache,       699 s       1,008 s in 30 rows
faster targets for m13 to m16, m18 and m19
============================================  ==========  ==================

The second run lost its summary line, so its figure is the sum of the rows'
own processor times; the third is the runner's summary with
``--base-passed``. Without optimization most rows compile in half the time,
but the rows whose mutant makes ``test-itlb`` or ``test-ghist`` print or run
to a watchdog took five minutes each, which is why those rows moved to
faster targets. On two otherwise idle cores the rows would take about
8.5 minutes. The costliest rows left are the first row of each testbench,
which fills the cache, and m12 with ``test-ftq``.

These figures were measured before rows m36 to m39 were added.

Loop buffer
~~~~~~~~~~~

The loop buffer of build E (``hf_lbuf.v`` and ``hf_lbuf_capture.v``) has rows
m36 to m39. Its share of the 30 rows follows its candidate lines. On the RTL of
commit f6d4cbf, ``draw.py`` lists 5,144 candidate lines in its default files
``rtl/hf_*.v``, and 386 of them are in the loop buffer (113 in ``hf_lbuf.v``
and 273 in ``hf_lbuf_capture.v``). The share is 30 × 386 / 5,144 = 2.25
rows. Without the files that have no unit in ``draw.py`` (``hf_ftq_train.v``,
``hf_icache_mshr.v``, ``hf_ittage.v``, ``hf_ittage_table.v`` and
``hf_prefetch.v``) it is 30 × 386 / 4,832 = 2.4 rows. Both are below four,
the least number of rows that a unit is given, so four rows were drawn, two
control and two data. The counts come from the scan of ``draw.py`` itself::

   python3 -c "import sys, glob; sys.path.insert(0, 'dv/mutants'); import draw; \
     print(sum(len(draw.scan(f)[1]) for f in glob.glob('rtl/hf_*.v')))"

The loop buffer compiles only with ``HF_BUILD_E``, so its draw lints with that
macro::

   dv/mutants/draw.py --seed husum-ifu-5 --count 4 --files 'rtl/hf_lbuf*.v' \
     --target test-lbuf --lint-flags +define+HF_BUILD_E

The rows were committed and then run with two jobs on the same RTL, first
against ``test-lbuf`` with its baseline built in a copy, and then, for the
rows that it killed, against the single test that fails first. The baseline
of the second run was the run of ``test-lbuf-exits`` and
``test-lbuf-random`` in the tree, which gave the same cycle counts as those
tests in ``test-lbuf``::

   dv/mutants/run.sh --jobs 2 --build-map "test-lbuf=lbuf/tb_lbuf" m36 m37 m38 m39
   dv/mutants/run.sh --jobs 2 --build-map "test-lbuf=lbuf/tb_lbuf \
     test-lbuf-exits=lbuf/tb_lbuf test-lbuf-random=lbuf/tb_lbuf" \
     --base-passed "test-lbuf-exits test-lbuf-random" m36 m38 m39

The baseline of ``test-lbuf`` passed in 137 s with 132 s of processor time.
The processor time of a row is that of its build and run, and the second
run found the compiler cache filled by the first.

=====  =======  ==========================  =========  =====  ====================  ======  =====
Row    Class    Line                        test-lbuf  CPU s  Single test           Result  CPU s
=====  =======  ==========================  =========  =====  ====================  ======  =====
m36    control  ``hf_lbuf.v`` 207           killed     10     ``test-lbuf-exits``   killed  6
m37    control  ``hf_lbuf.v`` 217           survived   37     none
m38    data     ``hf_lbuf.v`` 264           killed     38     ``test-lbuf-exits``   killed  7
m39    data     ``hf_lbuf_capture.v`` 88    killed     36     ``test-lbuf-random``  killed  8
=====  =======  ==========================  =========  =====  ====================  ======  =====

Row m36 keeps the expected record ``e`` after an end of supply, so the next
supply starts at the wrong record. Eight of the 14 tests failed.
``overflow``, ``rules`` and ``reset`` gave ``lk_index`` and ``lk_hit``
mismatches, and in ``exits``, ``spread``, ``random`` and ``soak`` the checker
assertions ``a_expect_rewinds`` and ``a_index_in_body`` stopped the
simulation before its verdict, which is why the runner reports
``FAIL lbuf.exits: no verdict``. ``bodies`` ended without a verdict as well,
and its log was overwritten by the second run before it was read. Row m38
reads row 0 of a bank in place of every other row, and row 6, past the last,
where the original wraps to row 0. Eight tests failed with ``cmp_uops``
mismatches. Row m39 inverts the age compare that names a lane's block in a
redirect, and only ``random`` and ``soak`` failed. Every row of the first run
ended within 56 s, and no failure in either run came from the cycle watchdog
or from the 300 s limit of ``test-lbuf``.

Row m37 survived all 14 tests of ``test-lbuf``. Its line sets ``supply_reg``
when ``lk_issue`` or ``lk_issue_lb`` is asserted, where the original needs
both. A cycle with ``lk_issue`` and without ``lk_issue_lb`` is a mismatch,
which is part of ``supply_end`` and clears the register in the branch before
it. The mutant therefore differs only in a cycle with ``lk_issue_lb`` and
without ``lk_issue``, which the port table of ``hf_lbuf`` in the build E
description rules out (``lk_issue_lb`` is asserted with ``lk_issue`` and
``lk_hit`` only), and which the testbench checker asserts never happens. No
legal stimulus can tell the two apart, so no test can be written that kills
the row. An ``eqy`` run of the ``supply_reg`` partition alone, with both
copies of ``hf_lbuf`` flattened and ``lk_issue_lb``, ``mismatch`` and
``supply_end`` left unmatched, found an induction counterexample in which
``lk_issue_lb`` is asserted without ``lk_issue``. With ``lk_issue_lb``
replaced by ``lk_issue_lb && lk_issue`` in both copies, the same partition
was proven equivalent. The other partitions were not run and no proof script is
kept, so the row is not counted as equivalent. It is waived in
``dv/mutants/waivers.tsv`` with that reason, the only waived row, and runs
in ``make test-mutants`` against ``test-lbuf-exits``, the fastest of the
tests it survives.
