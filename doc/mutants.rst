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

``dv/mutants/run.sh all`` first builds the unmutated tree once per bench named by the selected rows and runs every named test there. A row whose test does not pass on the unmutated tree is reported as not run, because its result would mean nothing. The rows then run three at a time (``-j``). For each row the runner copies the tree (without ``build`` and ``.git``), finds the line that reads as the ``old`` text, replaces it with the ``new`` text, builds the bench with its own make rule (``tb-build``, or ``unit-fv`` and ``unit-spc`` with an empty run list, two compile jobs each unless ``MUTANT_BUILD_JOBS`` says otherwise, through ``ccache`` when it is installed) and runs the test with the seed and plusargs of its suite. ``-u`` selects rows by unit and ``-b`` by the bench of their test. ``run.sh ID...`` runs single rows against the unmutated results already in the build directory, and ``run.sh baseline`` runs only the unmutated tree.

The fault is applied to the row's own line when that line still reads as the ``old`` text. Otherwise it is applied to the copy of the ``old`` text within 40 lines of the recorded line (``MUTANT_MOVE_WINDOW``), and the row is not run when no copy or more than one copy lies there. A common statement such as ``issue = 1'b1;`` appears in many branches, and a copy farther away can sit in another branch, which would test a different fault. The result line of a moved row gives the old and the new line number, and the row then gets its new line number in the table. Its ``old`` and ``new`` text stay as drawn. A row whose file no longer holds the ``old`` text at all is reported as ``LINE-GONE`` and fails the run until it leaves the table.

The benches are compiled with the optimisation of the ordinary ``unit-fv`` and ``unit-spc`` builds. The ``unit-fv`` and ``unit-spc`` builds of the runner pass ``--output-groups 0`` to Verilator (through ``UNIT_FV_VFLAGS`` and ``UNIT_SPC_VFLAGS``), so every generated C++ file is compiled on its own. A one-line fault changes few of them (3 of the 68 files of the ``unit-spc`` bench for m10), and ``ccache`` takes the others from the unmutated build. Every row builds in its own copy, so the runner sets ``CCACHE_BASEDIR`` to the copy and ``CCACHE_NOHASHDIR``, which lets the copies share cache entries.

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
     - The build failed, the test hit the wall-clock limit, gave no result line, or does not pass on the unmutated tree, or the row's line no longer holds the ``old`` text while several other lines do.
   * - ``LINE-GONE``
     - No line of the file reads as the ``old`` text any more. It counts as not run.

The wall-clock limit is 900 s for a top-level test and 300 s for a unit test. The top-level limit is above the suite's, because the testbench's watchdog of 600,000 cycles takes about 300 s at the simulation speed of this testbench, and a hang must end at the watchdog to count as caught. The limits can be changed with ``MUTANT_TOP_LIMIT`` and ``MUTANT_UNIT_LIMIT``. The run ends with ``N killed, N proved equivalent, N survived, N not run``.

Make targets
------------

``make mutants-ci`` runs every row whose test is on a unit bench (``fv/`` or ``spc/``). It builds the unmutated ``unit-fv`` and ``unit-spc`` benches and one bench per row, two rows at a time with two compile jobs each (``MUTANTS_CI_JOBS``, ``MUTANTS_CI_BUILD_JOBS``), under ``build/mutants_ci``. It fails when a row does not run, when a row survives that is neither waived nor listed in ``dv/mutants/known_survivors.txt``, and when a listed row is killed. A killed row that survives after a change of the RTL or of its test therefore fails the target, and a listed row that a new test kills must leave the list, so that it stays killed from then on.

``make mutants-ci`` is not part of ``make test``. With the ordinary optimisation and a shared ``ccache`` a ``unit-spc`` mutant still compiles for about 20 minutes on this 8-core machine while other builds run, two rows at a time, so the seven rows would more than double the time of ``.ci/run``.

``dv/mutants/known_survivors.txt`` holds the open survivors, one a line, with the row name and a one-line reason. A row stays on it until a test kills the row or ``eqy`` proves it equivalent. The bench of a survivor is kept under ``build/mutants_ci/<id>/tree/build`` so that other tests can be tried on it.

The rows whose test is on the top-level testbench stay out of ``make test``. Each of them needs a full build of the top-level testbench, which takes 10 to 15 minutes on the shared build machine, and a run of up to 900 s. ``make mutants`` runs the rows of the units in ``MUTANTS_UNITS``, the top-level rows included, and fails like ``mutants-ci``. A unit is added to ``MUTANTS_UNITS`` once its own tests pass.

Results
=======

Unit-bench rows
---------------

The speculation controller has since been split into several files, and the ``spc`` rows now point at the same statements in them:

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Row
     - Place
     - Statement
   * - m09
     - ``sfh_spc_decide.v`` line 516
     - Issue of a scan row at the scan pointer whose symbol is replayable (restoring below ``C``).
   * - m10
     - ``sfh_spc_decide.v`` line 521
     - Chain emptied when that scan row is both head and tail.
   * - m11
     - ``sfh_spc_decide.v`` line 539
     - A walk row step frees its context when the symbol is no longer lagging.
   * - m13
     - ``sfh_spc_walk.v`` line 327
     - Reset value of ``clast_seq_q``, the last built row of a walk context.
   * - m25
     - ``sfh_spc_mirror.v`` line 104
     - Start value of the search for the oldest open gap.

The ``fv`` rows were run on the RTL of commit 79060f6 with the runner of commit e924569, through ``dv/mutants/run.sh -c -j 2 -b fv all``. The unmutated bench passed ``random:101`` (20,000 items, 19,151 records). m27 was killed by ``random:101`` at cycle 4,166, with a record value off in the low bits (``00004e2c4a19`` seen, ``00004e2b4a1a`` expected), and m28 survived and is waived. The run took 1,354 s with a load average between 14 and 36 on 8 cores, most of it in the unmutated build, whose objects were not yet in ``ccache`` under the relative paths.

The ``spc`` rows were run on the same RTL with the runner of commit b668bfe, through ``dv/mutants/run.sh -c -j 2 -b spc all``. The unmutated ``unit-spc`` bench, built with the ordinary optimisation, passed ``gap_in_order:2`` (840 records, 8 walks) in 15 s, ``random_a:101`` (9,009 records, 61 walks) in 33 s and ``walk_live:4`` (4,144 records, 6 walks) in 22 s. Its build took 12.8 minutes with 47 of its objects already in ``ccache``. m10 was killed by ``random_a:101`` at cycle 13,977, with a ``SYM_COMMIT`` of symbol 233 at sequence number 1,930 and no ``REPLAY`` record since the symbol's last walk, as before the split. The run was stopped while m09 and m11 were building, so m09, m11, m13 and m25 have no result on the split controller yet. The first complete run of ``make mutants-ci`` gives them.

On the RTL of commit 7c9efc4 (the split controller with 64-bit ticks), a run of ``make mutants-ci`` killed m27 (``unit_fv_random`` at cycle 4,171), found m28 surviving as waived, and found m13 and m25 surviving: m25 passes ``random_a:101`` with 8,279 records and 35 walks instead of 9,009 and 61. m09, m10 and m11 did not run there, because the tick port had moved their lines by six, and the table now points at the moved lines. m25 is listed as an open survivor beside m13.

The ``spc`` results in the table below were obtained before the split.

The rows of the unit benches were run on the RTL of commit cc993a7 with the benches and runner of commit 958b915, on a build machine shared with other jobs (a load average near 30 on 8 cores, with all memory in use). ``make mutants-ci MUTANTS_CI_JOBS=2 MUTANTS_CI_BUILD_JOBS=2`` ran the unmutated benches and every row. On the unmutated tree it passed ``fv/random:101``, ``spc/gap_in_order:2`` and ``spc/walk_live:4``, and reported ``spc/random_a:101`` as not run at the wall-clock limit of 300 s, so that m10, m13 and m25 were not run by the target. These three rows were then run from the same tree with ``dv/mutants/run.sh m10 m13 m25`` and ``MUTANT_UNIT_LIMIT=900``, after the unmutated bench had passed ``random_a:101`` with the same binary in 892 s.

.. list-table::
   :header-rows: 1
   :widths: 7 7 18 58

   * - Row
     - Unit
     - Result
     - Detail
   * - m09
     - spc
     - SURVIVED
     - The fault was applied to line 756, the copy of ``issue = 1'b1;`` nearest the drawn line number, which sits in another branch, and ``gap_in_order:2`` passed with the same 840 records and 8 walks as the unmutated tree. The row was killed on commit 439b0ac, where the fault sat on the drawn statement. The row now names that statement again and no longer takes the nearest copy.
   * - m10
     - spc
     - KILLED
     - ``random_a:101`` at cycle 13,977, ``SYM_COMMIT`` of symbol 233 at sequence number 1,930 with no ``REPLAY`` record since the symbol's last walk. The ``unit-spc`` bench now fails a ``SYM_COMMIT`` record with no ``REPLAY`` record of its symbol since the symbol's last ``SYM_COMMIT``, because a symbol walks only when it has a logged message above its applied point to replay. It also fails a ``REPLAY`` record at or below the symbol's applied point (the highest sequence number of its ``COMMITTED``, ``REPLAY`` and ``SYM_COMMIT`` records), because a message there produces no record. The unmutated bench passes ``random_a:101`` with these checks.
   * - m11
     - spc
     - NOT-RUN
     - In ``make mutants-ci`` the test reached the wall-clock limit of 300 s, although the unmutated bench passed ``walk_live:4`` in the same run. A second run with ``MUTANT_UNIT_LIMIT=900`` had not finished when this table was written.
   * - m12
     - spc
     - LINE-GONE
     - ``sfh_spc_replay.v`` no longer has the line ``wire walk_row = walk_req && row_ok[walk_ctx];``, because the walk chase replaced the read request logic. The row left the table under the table rules.
   * - m13
     - spc
     - SURVIVED
     - ``random_a:101`` passes with the same 9,009 records and 61 walks as the unmutated tree. On the split controller ``clast_seq_q`` of a context is read only while its ``cbuilt_q`` bit is set (``rp_last_seq`` for a ``SYM_COMMIT`` of a built walk, and the low bound of running walks), and the write that sets ``cbuilt_q`` also loads ``clast_seq_q``, so the reset value is never read. ``eqy`` on ``sfh_spc_walk`` does not prove it, because it matches ``clast_seq_q`` in both trees and finds the four partitions of that register different. The row is listed in ``dv/mutants/known_survivors.txt``.
   * - m25
     - spc
     - SURVIVED
     - Open. Run with ``MUTANT_UNIT_LIMIT=900``, ``random_a:101`` passes with 8,279 records and 35 walks instead of 9,009 and 61, so the fault changes how messages are handled but every final value still matches the model. No check of the bench ties the number of walks or the kind of each record to the interface closely enough to catch it.
   * - m27
     - fv
     - KILLED
     - ``random:101`` at cycle 4,166, a record value off in the low bits.
   * - m28
     - fv
     - SURVIVED
     - Waived (see `Waivers`_).

With m12 gone, the unit-bench rows stand at 2 killed, 4 survived (m28 waived) and 1 not run, so ``make mutants-ci`` fails.

Build and run times
-------------------

The times below were measured on the same loaded machine, so they show the order of magnitude only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Time
   * - ``make unit-spc NPROC=2`` before the bench change (commit cc993a7), ``ccache`` off
     - 3,430 s to build, 3,933 s with its 15 runs, all passing
   * - ``make unit-fv NPROC=2`` before the bench change (commit cc993a7), ``ccache`` off
     - 114 s to build, 134 s with its 8 runs, all passing
   * - ``make unit-fv NPROC=2`` after the bench change (commit 196a595), ``ccache`` off
     - 142 s to build, 169 s with its 8 runs, all passing with the same record counts
   * - Compiling the generated file that holds the test processes of ``tb_sfh_spc`` at ``-Os``, one job, before and after the bench change
     - 149 s and 108 s (the main test process is 2,385 and 2,327 lines of C++, of 44 MB generated in all)
   * - Unmutated ``unit-spc`` build of ``make mutants-ci`` (``-O0``, one object per generated file)
     - 740 s, of which 460 s in Verilator
   * - One ``unit-spc`` mutant build with the unmutated objects in ``ccache``, five builds at once
     - about 24 minutes, nearly all in Verilator
   * - Runs of the changed ``unit-spc`` bench (commit 958b915, ``-O0`` binary of ``make mutants-ci``)
     - 13 of the 15 runs passed with the record counts of the runs before the change. ``random_b:102`` and ``random_c:103`` were started and stopped unfinished to free the machine for the mutant runs, so they have not been run on the changed bench.
   * - ``make mutants-ci MUTANTS_CI_JOBS=2 MUTANTS_CI_BUILD_JOBS=2``
     - 3,427 s
   * - Unmutated ``unit-spc`` build of ``make mutants-ci`` with the ordinary optimisation (commit 79060f6), empty cache, load average near 30 with all memory in use
     - Verilator took about 4 minutes, and 47 of the 124 generated files were compiled in the following 35 minutes, when the build was stopped. Its objects stay in ``ccache``.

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

The survivors below are open. None of them has a new test or an ``eqy`` proof yet, and none was run again after commit f3e2b4f. No top-level test has been written for them. The equivalence notes of m02, m06, m17 and m20 are reasoning only and need an ``equivalent:`` note with a passing proof, or a waiver, before ``make mutants`` can pass.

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

The unit-bench survivors m09, m13 and m25 on the RTL of commit cc993a7 are open as well.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Test needed
   * - m09
     - A run of ``gap_in_order:2`` with the fault on the drawn statement (line 516 of ``sfh_spc_decide.v``). No new test is needed unless that run survives.
   * - m13
     - A proof that the reset value of ``clast_seq_q`` is never read, which needs the invariant that a set ``cbuilt_q`` bit implies a loaded ``clast_seq_q`` (a sequential proof such as ``mcy`` or ``sby`` with that invariant, rather than the partitioned ``eqy`` comparison). No test can kill it if the reasoning above holds.

The test column of m22 names ``late_fill:26``, because ``late_fill`` compares the lost interval that the count sets and ``gap_fill`` loses no entry. The row has not been run against ``late_fill`` yet, so it stays open until that run kills it.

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
