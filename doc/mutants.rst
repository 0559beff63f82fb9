==================
Planted RTL faults
==================

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults in the RTL of the seven units, 30 as drawn and 28 since m26 and m12 left it under the table rules below. These are deliberate test bugs. Each one is applied only to a copy of the tree under ``build/mutants/<id>/``, the testbench of its named test is built from that copy, and the test is run with its seed. A fault is caught when the test fails. The product RTL never carries a mutant or a switch for one.

Table
=====

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - ``id``
     - Row name, ``m01`` upwards in drawing order.
   * - ``unit``
     - Unit of the file.
   * - ``class``
     - ``control`` or ``datapath``, from the drawing rules below.
   * - ``file``, ``line``
     - Place of the fault in the product tree.
   * - ``operator``
     - Fault operator from the list below.
   * - ``old``, ``new``
     - The line's text without its indentation, before and after the fault.
   * - ``test``
     - Bench, test and seed that should catch the fault: ``top/NAME:SEED`` for the top-level testbench, ``fv/NAME:SEED`` for ``make unit-fv`` and ``spc/NAME:SEED`` for ``make unit-spc``.
   * - ``note``
     - Empty, ``waived:`` and the reason for a waived survivor, or ``equivalent:`` and the module in which ``eqy`` proves the mutant equivalent.

The table was committed before any run. A row leaves it only if it does not build or its line is gone, and later draws only add rows. The ``old`` and ``new`` text of a drawn row is never edited.

Drawing
=======

``dv/mutants/draw.py`` draws the lines once. It reads the file lists ``rtl/<unit>/<unit>.f`` of ``ing``, ``arb``, ``msx``, ``sym``, ``spc``, ``fv`` and ``out``. Shared cells in ``rtl/common`` and the top level are not drawn from. A generated file (``sfh_fv_recip_rom.v``) is skipped, because its faults belong to its generator.

Blank lines, comments, declarations without an assignment, module and instance port lines, ``for`` headers, ``begin``/``end``/``else``/``case`` lines and lines that test ``rst_n`` are skipped. A net declaration with an assignment counts as logic. A line is a control line when it is an ``if`` condition, or when its right-hand side holds a comparison, a logical operator or a select (``?``), or when it assigns a one-bit constant or a name that reads as state, valid, ready, enable, select, request, pop, push and the like. Every other logic line is a datapath line. Operators are not applied inside bit ranges or replication counts, because those are widths rather than logic. A line is a candidate only when at least one operator of its class applies.

The draw takes 15 control lines and 15 datapath lines with ``shuf -n 15``, each pool with its own fixed random source (``yes scheelite-mutants-1-control`` and ``yes scheelite-mutants-1-datapath``). The fault on a drawn line is then picked with ``shuf -n 1`` from every operator and position that applies, again with a fixed source named after the file and line. The draw found 1,240 control and 405 datapath candidate lines. Note that another version of coreutils ``shuf`` may draw differently, so the committed table is the record of the draw, not the script's rerun. ``draw.py --add N`` appends N rows from lines not yet in the table, with sources named after the next draw number. ``draw.py --list`` prints every candidate line with its class and operators.

Operators
---------

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Operator
     - Class
     - Fault
   * - ``eq-swap``
     - control
     - ``==`` and ``!=`` exchanged
   * - ``logic-swap``
     - control
     - ``&&`` and ``||`` exchanged
   * - ``compare-swap``
     - control
     - ``<`` and ``<=`` exchanged, ``>`` and ``>=`` exchanged (comparisons only, never a non-blocking assignment)
   * - ``invert-operand``
     - control
     - ``!`` put before an operand of a condition or select, or an existing ``!`` removed
   * - ``const-flip``
     - both
     - ``1'b0`` and ``1'b1`` exchanged
   * - ``inc-by-two``
     - datapath
     - ``+ 1`` made ``+ 2`` and ``- 1`` made ``- 2`` (also for ``1'b1`` and ``N'd1``)
   * - ``add-sub-swap``
     - datapath
     - binary ``+`` and ``-`` exchanged
   * - ``and-or-swap``
     - datapath
     - binary ``&`` and ``|`` exchanged
   * - ``drop-not``
     - datapath
     - a ``~`` removed
   * - ``index-off-by-one``
     - datapath
     - a constant bit index or part select moved down by one bit (up when it starts at bit 0)

Running
=======

``dv/mutants/run.sh all`` first builds the unmutated tree once per bench named by the selected rows and runs every named test there. A row whose test does not pass on the unmutated tree is reported as not run, because its result would mean nothing. The rows then run three at a time. For each row the runner copies the tree (without ``build`` and ``.git``), looks up the line that reads as the ``old`` text (the one nearest the drawn line number, because edits above it move lines), replaces it with the ``new`` text, builds the bench with its own make rule (``tb-build``, or ``unit-fv`` and ``unit-spc`` with an empty run list, two compile jobs each unless ``MUTANT_BUILD_JOBS`` says otherwise, through ``ccache`` when it is installed) and runs the test with the seed and plusargs of its suite. ``-u`` selects rows by unit and ``-b`` by the bench of their test. ``run.sh ID...`` runs single rows against the unmutated results already in the build directory, and ``run.sh baseline`` runs only the unmutated tree.

A survivor whose note reads ``equivalent: MODULE`` is compared with ``eqy`` against the unmutated tree, with ``MODULE`` as the top of both sides and the file lists of its unit and of ``rtl/common``. The row counts as equivalent only when ``eqy`` passes, and otherwise it stays a survivor.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Meaning
   * - ``KILLED``
     - The test printed ``FAIL`` (its cycle watchdog included), or a bound checker assertion stopped the simulation.
   * - ``SURVIVED``
     - The test printed ``PASS`` and exited with status zero.
   * - ``EQUIVALENT``
     - The row survived and ``eqy`` proved the module named in its note unchanged.
   * - ``NOT-RUN``
     - The build failed, the test hit the wall-clock limit, gave no result line, or does not pass on the unmutated tree.
   * - ``LINE-GONE``
     - No line of the file reads as the ``old`` text any more. It counts as not run.

The wall-clock limit is 900 s for a top-level test and 300 s for a unit test. The top-level limit is above the suite's, because the testbench's watchdog of 600,000 cycles takes about 300 s at the simulation speed of this testbench, and a hang must end at the watchdog to count as caught. The limits can be changed with ``MUTANT_TOP_LIMIT`` and ``MUTANT_UNIT_LIMIT``. The run ends with ``N killed, N proved equivalent, N survived, N not run``.

Make targets
------------

``make mutants-ci`` runs every row whose test is on a unit bench (``fv/`` or ``spc/``). It is not yet part of ``make test`` and CI, because m10 survives with no test and m11, m13 and m25 have not run on the current RTL, so the target would fail. It joins ``make test`` once every row has run and m10 has its test. It fails when a row survives without a waiver, does not run, or survives after ``eqy`` failed to prove it equivalent, so a row that was killed and survives after a change of the RTL or the test fails CI. It builds the unmutated ``unit-fv`` and ``unit-spc`` benches and one bench per row, four rows at a time with two compile jobs each (``MUTANTS_CI_JOBS``, ``MUTANTS_CI_BUILD_JOBS``), under ``build/mutants_ci``.

The rows whose test is on the top-level testbench stay out of CI. Each of them needs a full build of the top-level testbench, which takes several minutes, and a run of up to 900 s. ``make mutants`` runs the rows of the units in ``MUTANTS_UNITS``, the top-level rows included, outside CI, and fails like ``mutants-ci``. A unit is added to ``MUTANTS_UNITS`` once its own tests pass.

Results
=======

Unit-bench rows
---------------

The rows of the unit benches were run with ``make mutants-ci`` on the RTL of commit 439b0ac, on a build machine shared with other jobs (a load average near 30 on 8 cores). The unmutated ``unit-fv`` bench passed ``fv/random:101``.

.. list-table::
   :header-rows: 1
   :widths: 7 7 18 58

   * - Row
     - Unit
     - Result
     - Detail
   * - m09
     - spc
     - KILLED
     - ``gap_in_order`` at cycle 11,551, a ``SYM_COMMIT`` record with the wrong value. The drawn line is now line 761 of the post-gap branch.
   * - m10
     - spc
     - SURVIVED
     - Open. With the chain-valid bit left set after the scan pops the last row of a chain, ``random_a`` gives 9,022 records and 83 walks instead of 9,009 and 61, and still passes, because a walk over rows at or below the applied point changes no value. The missing test is a check in the ``unit-spc`` bench that compares the ``REPLAY`` and ``SYM_COMMIT`` records of each symbol with the model, or at least that no ``REPLAY`` record carries a sequence number at or below its symbol's applied point.
   * - m11, m13, m25
     - spc
     - NOT-RUN
     - In the first run the unmutated ``unit-spc`` build passed the build limit of 1,800 s, and every ``spc`` row was reported as not run. The limit is now 3,600 s and the benches are compiled at ``-O0``. In the second run the unmutated ``unit-spc`` bench passed ``gap_in_order:2``, ``random_a:101`` and ``walk_live:4`` after a build of about 30 minutes, and these rows were still building or waiting when this table was written, so they have no result on this commit yet.
   * - m12
     - spc
     - LINE-GONE
     - ``sfh_spc_replay.v`` no longer has the line ``wire walk_row = walk_req && row_ok[walk_ctx];``, because the walk chase replaced the read request logic. The row leaves the table under the table rules.
   * - m27
     - fv
     - KILLED
     - Record value off in the low bits at cycle 4,166.
   * - m28
     - fv
     - SURVIVED
     - Waived (see `Waivers`_).

The first run took 32 minutes and the second had run for over 40 when this was written, because a ``unit-spc`` build alone takes about half an hour under that load. The target of a few minutes for ``mutants-ci`` on an unloaded machine with 8 cores has not been measured. With m12 gone, m09 and m27 killed, m10 open and m28 waived, ``make mutants-ci`` stands at 2 killed, 2 survived (one waived) and 3 not run, and fails.

Top-level rows
--------------

The top-level rows were not run again on this commit. The results below come from the earlier run of ``dv/mutants/run.sh all`` recorded with commit f3e2b4f, with each row run on a copy of the tree taken when the row started. That run passed every named top-level test and ``fv/random:101`` on the unmutated tree. The three named ``unit-spc`` tests failed on the unmutated tree then, so the ``spc`` rows did not run.

.. list-table::
   :header-rows: 1
   :widths: 7 7 18 58

   * - Row
     - Unit
     - Result
     - Detail
   * - m01
     - ing
     - SURVIVED
     - ``random_a`` offers no frame that misses the group filter. The row was also run against ``agent_random``, the only test that corrupts the destination port, and survived there too.
   * - m02
     - ing
     - SURVIVED
     - Equivalent. The walk step repeats the same branch for the same lane, so leaving ``stop`` low only repeats the same assignments.
   * - m03
     - arb
     - KILLED
     - Cycle watchdog of ``smoke``.
   * - m04
     - arb
     - KILLED
     - ``a_read_valid`` in the arbiter checker.
   * - m05
     - arb
     - KILLED
     - ``a_read_valid`` in the arbiter checker.
   * - m06
     - arb
     - SURVIVED
     - Equivalent. Opening an entry clears its row of ``below_q``, and only rows of real entries are read, so the reset value is never seen.
   * - m07
     - arb
     - KILLED
     - A sequence number neither delivered nor reported lost.
   * - m08
     - arb
     - SURVIVED
     - A held entry is reported with an extra ``GAP_SET``. The speculation controller ignores it apart from starting an empty scan, so no port shows it. No check looks at the marker stream.
   * - m09 to m13
     - spc
     - NOT-RUN
     - The named ``unit-spc`` tests fail on the unmutated tree.
   * - m14
     - out
     - SURVIVED
     - Provisional records are no longer held for their verdict. Only ``smoke``, ``random_a`` and ``latency`` compare hedges exactly, and none of them has a bad cut-through frame.
   * - m15
     - out
     - KILLED
     - ``dq_no_pop_when_empty`` in the output checker.
   * - m16
     - ing
     - KILLED
     - Records missing.
   * - m17
     - ing
     - SURVIVED
     - Probably equivalent. The changed bytes lie past the frame's last byte, where no message reaches.
   * - m18
     - ing
     - KILLED
     - Wrong record values.
   * - m19
     - ing
     - KILLED
     - ``VERDICT`` for a frame that was not bad.
   * - m20
     - ing
     - SURVIVED
     - Equivalent. ``pos_q`` is loaded in every header beat before the walk reads it.
   * - m21
     - arb
     - SURVIVED
     - No test fills the middle of a gap, so no entry is split.
   * - m22
     - arb
     - SURVIVED
     - The ``GAP_SET`` count is used only for a lost entry, and ``gap_fill`` loses none. ``late_fill`` checks the lost interval.
   * - m23
     - arb
     - KILLED
     - ``VERDICT`` with no kept message.
   * - m24
     - arb
     - KILLED
     - A ``SPECULATIVE`` record never committed.
   * - m25
     - spc
     - NOT-RUN
     - The named ``unit-spc`` test fails on the unmutated tree.
   * - m26
     - fv
     - NOT-RUN
     - Build error. ``fv_prev_q[1]`` lies outside the array, which ``unit-fv`` builds as an error (``SELRANGE``). The row leaves the table under the table rules.
   * - m27
     - fv
     - KILLED
     - Record value off in the low bits.
   * - m28
     - fv
     - SURVIVED
     - Equivalent. Only bit 0 of the final sum changes, and the fair value takes the sum from bit 24 up.
   * - m29
     - out
     - KILLED
     - Wrong hedge value.
   * - m30
     - out
     - KILLED
     - Records missing.

The first run used a wall-clock limit of 240 s, which ended m03 before its watchdog. m03 was run again alone with the present limit of 900 s, and the watchdog fired at 301 s. With that row the table stands at 13 killed, 10 survived and 7 not run. The equivalence notes above are reasoning only. No row has been proved equivalent with ``eqy`` or ``mcy`` yet.

Open survivors
--------------

The survivors below are open. None of them has a new test or an ``eqy`` proof yet, and none was run again on this commit, so the top-level group ``run_checks_test`` planned for their tests does not exist yet. The equivalence notes of m02, m06, m17 and m20 are reasoning only and need an ``equivalent:`` note with a passing proof, or a waiver, before ``make mutants`` can pass.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Test needed
   * - m01
     - Frames that miss the group filter on line A, one with the wrong destination port and one with the wrong address but a listed port, with ``GROUP_MISS`` compared and no record from either frame.
   * - m08
     - A checker assertion in the arbiter that a ``GAP_SET`` never reports an entry in the held state.
   * - m14
     - Line A only with exact hedges and bad cut-through frames whose messages would move a fair value past its band, so that a hedge fired before the bad ``VERDICT`` fails the run.
   * - m21
     - A recovery answer that fills only the middle of a real gap held in entry 1, 2 or 3, so that the gap is split and the upper part keeps the parent's request state and order.

m22 needs no new test, because ``late_fill`` compares the lost interval that the count sets. Its table entry names ``gap_fill`` and is left for the architect to change.

Waivers
=======

At most two survivors may be waived, each with its reason in the ``note`` column. One row is waived.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - m28
     - Only bit 0 of the final sum of ``sfh_fv_prefix_add`` changes, and its one user, ``sfh_fv_loop``, keeps the sum from bit ``SFH_ALPHA_FRAC`` (24) up. An ``eqy`` run on ``sfh_fv_loop`` was started but did not finish its partitioning in the time available, so the row is waived on this reasoning rather than proved.
