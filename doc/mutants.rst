Mutation testing
================

The unit testbenches are checked against planted faults. A mutant is a
one-line change to one RTL line, such as an inverted condition or a constant
flipped from ``1'b1`` to ``1'b0``. The mutants are deliberate test bugs. Each
one is applied to a copy of the tree under ``build/mutants/<id>/`` and never
to ``rtl/`` itself. The unit's test target is then run in the copy, and the
mutant counts as killed when that target fails.

The mutants are kept in ``dv/mutants/table.tsv``. The table holds 30 rows, half
of them on control lines. It is drawn once by ``dv/mutants/draw.py`` and
committed before any mutant is run. Later draws only append rows. A row is
removed only when it does not build or when its line is gone from the RTL.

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
``hf_fetch.v``, ``hf_fetch_outq.v``   hf_fetch, ``test-fetch``
``hf_icache.v``                       hf_icache, ``test-icache``
``hf_itlb.v``                         hf_itlb, ``test-itlb``
``hf_pdec.v``                         hf_pdec, ``test-dec``
``hf_uopc*.v``                        hf_uopc, ``test-dec``
``hf_ifu.v``                          hf_ifu, ``test-top``
====================================  ======================================

A row may name a narrower target than its unit's when that target runs the
testbench that kills it. ``test-bpu-stub`` builds and runs only the
``tb_bpu`` build with the timing stubs of ``test-bpu``, and
``test-dec-decode`` and ``test-dec-pdec`` run the ``tb_decode`` and
``tb_pdec`` builds of ``test-dec``. They are defined in
``dv/mutants/tests.mk`` and are not part of ``make test`` on their own.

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
result file away from ``build/mutants``. At the end the runner prints the
wall-clock time and the processor time of the baselines and of the rows.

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
seconds, cpu (processor seconds of the target and its children) and detail. For a kill, the detail is the watchdog message or else
the last failure line of the testbench.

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

Every unit with rows in the table passes its own tests, so all 30 rows are
joined. ``make test-mutants`` depends on the unit targets ``test-bpu``,
``test-ctl``, ``test-dec``, ``test-fetch``, ``test-ftq``, ``test-ghist``,
``test-icache`` and ``test-itlb``. They run in the tree first and stand for
the baselines, so the runner copies and builds only the mutants
(``--base-passed``). ``test-bpu-stub``, ``test-dec-decode`` and
``test-dec-pdec`` count as passed with ``test-bpu`` and ``test-dec``, of
which they are single builds. ``make mutants`` builds its own baselines.

Results
-------

The results below come from ``dv/mutants/run.sh`` on the joined rows and on
the rows that are not joined, in the order of the table. A test target is
first run on an unmutated copy, and every one of them passed there.

========  ===========  ==========================================================
Result    Rows         Notes
========  ===========  ==========================================================
killed    m01, m02,    Joined rows m06 to m10, m18 and m19 are killed in CI
          m06 to m10,
          m12 to m16,
          m18 to m26
equiv.    m17          The line drives ``unused_ok``, a lint sink read by
                       nothing; ``eqy`` proves the mutant equal to the original
                       (``dv/mutants/m17.eqy``)
survived  m03, m04,    ``test-bpu`` does not catch a wrong return flag at F2, a
          m05          training handshake held open during the sweep, or a
                       reset term lost from the training register; these need
                       new tests
removed   m11          Its line, inside the FTQ pointer age function, is gone
                       since that function moved to ``rtl/include/hf_ftq_ptr.vh``
not run   m27 to m31   The run was stopped for lack of time; m31 replaces m11
========  ===========  ==========================================================
