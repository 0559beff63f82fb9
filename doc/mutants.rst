==================
Planted RTL faults
==================

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults in the RTL of the seven units. Three draws gave 36 rows (30, 4 and 2), and 30 remain since m03, m04, m05, m12, m21 and m26 left the table under the rules below. These are deliberate test bugs. Each one is applied only to a copy of the tree under ``build/mutants/<id>/``, the testbench of its named test is built from that copy, and the test is run with its seed. A fault is caught when the test fails. The rows of the top-level testbench can also share one copy under ``build/mutants_top/``, each behind a run-time select of that copy (see `Top-level rows in one build`_). The product RTL never carries a mutant or a switch for one.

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

``dv/mutants/run.sh all`` first builds the unmutated tree once per bench named by the selected rows and runs every named test there. A row whose test does not pass on the unmutated tree is reported as not run, because its result would mean nothing. The rows then run three at a time (``-j``), counted as running jobs. For each row the runner copies the tree (without ``build`` and ``.git``), finds the line that reads as the ``old`` text, replaces it with the ``new`` text, builds the bench with its own make rule (``tb-build``, or ``unit-fv`` and ``unit-spc`` with an empty run list, two compile jobs each unless ``MUTANT_BUILD_JOBS`` says otherwise, through ``ccache`` when it is installed) and runs the test with the seed and plusargs of its suite. ``-u`` selects rows by unit and ``-b`` by the bench of their test. ``run.sh ID...`` runs single rows against the unmutated results already in the build directory, and ``run.sh baseline`` runs only the unmutated tree.

The fault is applied to the row's own line when that line still reads as the ``old`` text. Otherwise it is applied to the copy of the ``old`` text within 40 lines of the recorded line (``MUTANT_MOVE_WINDOW``), and the row is not run when no copy or more than one copy lies there. A common statement such as ``issue = 1'b1;`` appears in many branches, and a copy farther away can sit in another branch, which would test a different fault. The result line of a moved row gives the old and the new line number, and the row then gets its new line number in the table. Its ``old`` and ``new`` text stay as drawn. A row whose file no longer holds the ``old`` text at all is reported as ``LINE-GONE`` and fails the run until it leaves the table.

The benches are compiled with the optimisation and the sizes of the ordinary builds, so ``unit-spc`` has 256 symbols and ``unit-fv`` and the top-level testbench the full 4,096 (see the test plan, section Unit benches). Every build of the runner passes ``--output-groups 0`` to Verilator (through ``UNIT_FV_VFLAGS``, ``UNIT_SPC_VFLAGS`` and ``VERILATOR`` for ``tb-build``), so every generated C++ file is compiled on its own. In a unit bench a one-line fault changes few of them, and ``ccache`` takes the others from the unmutated build. The default grouping of the top-level testbench puts the model in three files of which a fault changes at least one, and each of them compiles for more than 30 minutes on the shared machine. ``MUTANT_TOP_OPT`` sets another C++ optimisation for the top-level testbench (for example ``-O0``, which compiles the 100 MB of generated C++ faster and simulates more slowly) by replacing ``TB_OPT_VFLAGS``, and the unmutated build of the same run uses the same one. Without it the testbench is compiled as in ``make test-top`` (``-O1`` for the evaluation code, ``-O0`` for construction). Every row builds in its own copy, so the runner sets ``CCACHE_BASEDIR`` to the copy and ``CCACHE_NOHASHDIR``, which lets the copies share cache entries.

A survivor whose note reads ``equivalent: MODULE`` is compared with ``eqy`` against the unmutated tree, with ``MODULE`` as the top of both sides, the file lists of its unit and of ``rtl/common``, and the ``sat`` strategy of ``eqy`` at depth 3 on every partition. The row counts as equivalent only when ``eqy`` passes, and otherwise it stays a survivor.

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
     - The build failed, the test hit the wall-clock limit, gave no result line, or does not pass on the unmutated tree, or the row's line no longer holds the ``old`` text while several other lines do, none or more than one of them within the window.
   * - ``LINE-GONE``
     - No line of the file reads as the ``old`` text any more. It counts as not run.

The wall-clock limit is 900 s for a top-level test and 300 s for a unit test. The top-level limit is above the suite's, because the testbench's watchdog of 600,000 cycles takes about 300 s at the simulation speed of this testbench, and a hang must end at the watchdog to count as caught. The limits can be changed with ``MUTANT_TOP_LIMIT`` and ``MUTANT_UNIT_LIMIT``. The run ends with ``N killed, N proved equivalent, N survived, N not run``.

Top-level rows in one build
---------------------------

The rows whose test is on the top-level testbench share one build of it. ``dv/mutants/schema.sh`` copies the tree to ``build/mutants_top/stage``, and ``dv/mutants/schema.py`` rewrites every top-level row into that one copy, each behind a run-time select. Every module of the copy that holds a row declares a 32-bit ``mutant_select``, read once in an ``initial`` block from the plusarg ``+mutant=N``, where N is the number of the row (``+mutant=17`` for m17). With no plusarg, or ``+mutant=0``, no row is selected and the copy computes what the product computes. The copy is synced by content into ``build/mutants_top/tree``, so that a second run rebuilds only what changed, and it is built once with ``tb-build``. The rewrite is made from the ``old`` and ``new`` text of each row, on the line that ``run.sh`` would change, in one of the forms below (K is the number of the row).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Line
     - Rewrite
   * - Procedural statement (``x <= e;``, ``x = e;``)
     - ``if (mutant_select == K) NEW else OLD``
   * - ``if (...) begin`` header, also one that spans several lines
     - The condition becomes ``(mutant_select == K) ? (NEW) : (OLD)``.
   * - ``wire ... = e;`` or ``assign ... = e;``
     - The right-hand side becomes ``(mutant_select == K) ? (NEW) : (OLD)``.
   * - Last line of a multi-line expression that is one bracketed operand
     - The operand becomes ``((mutant_select == K) ? NEW : OLD)``.
   * - Condition of a generate block (m31)
     - Written out in ``schema.py``. Both blocks compute the stall of the recovery stream, and each block takes its ready from the select. The form is applied only where the file still reads as the text it replaces.

A ternary keeps the operators of each side together, so every other precedence and width stays as in the plain copy. The rows of one file are rewritten from the bottom up. ``schema.py`` reports a row whose line is not found, or whose line fits none of these forms, as ``NOT-HANDLED`` and leaves it out of the copy. The runner then reports it as ``NOT-RUN``, and that row must be run on its own copy with ``run.sh ID``.

``make mutants-top`` builds the copy (four compile jobs, ``MUTANT_BUILD_JOBS``) and runs the test of every top-level row first with no select. A row whose test fails there is not run. Each row is then run with its select, four runs at a time (``MUTANTS_TOP_JOBS``), with the plusargs, the wall-clock limit and the result lines of ``run.sh``. A survivor noted as equivalent is proved with ``eqy`` on a plain copy of ``rtl/`` with only its row applied. The target fails like ``mutants-ci``.

``make mutants-top-check`` checks the rewrite without a simulation. It runs ``make lint-default`` on the copy, which has no select set, and proves every rewritten module equal in two ways: with ``SFH_MUTANT_SELECT`` defined as K against a plain copy with only row K applied, and with it defined as 0 against ``rtl/``. Each proof reads both sides with the file lists of the unit and of ``rtl/common``, flattens them, turns asynchronous resets into synchronous ones (``async2sync``) and runs ``equiv_make``, ``equiv_simple -seq 3``, ``equiv_induct -seq 3`` and ``equiv_status -assert`` of Yosys. It passes only when every matched net is proved. ``eqy`` is not used here, because it splits the gap table of the arbiter into thousands of partitions with a solver process each. Under the define ``mutant_select`` is a ``localparam``, because the reset values of m06 and m20 must stay constant for Yosys. ``sfh_ing`` is compared at its default ``LINE`` and at ``LINE`` 2, the recovery stream, because m31 changes both of its generate blocks. The plusarg itself is outside these proofs. The evidence for it is the runs with no select, which must pass, and the comparison of rows with their runs on a copy of their own (see `Top-level rows`_).

Make targets
------------

``make mutants-ci`` runs every row whose test is on a unit bench (``fv/`` or ``spc/``). It builds the unmutated ``unit-fv`` and ``unit-spc`` benches and one bench per row, two rows at a time with two compile jobs each (``MUTANTS_CI_JOBS``, ``MUTANTS_CI_BUILD_JOBS``), under ``build/mutants_ci``. It fails when a row does not run, when a row survives that is neither waived nor listed in ``dv/mutants/known_survivors.txt``, and when a listed row is killed. A killed row that survives after a change of the RTL or of its test therefore fails the target, and a listed row that a new test kills must leave the list, so that it stays killed from then on.

``make mutants-proofs`` runs the properties that back a waiver, and ``mutants-ci`` runs it first. ``dv/mutants/hold_class.sv`` is bound into ``sfh_spc_decide`` and states that a record is of kind ``PROVISIONAL`` exactly when its hedge class is ``HEDGE_HOLD``. ``dv/mutants/hold_class.ys`` proves it with the SAT solver of Yosys, in the default build and with ``SFH_NO_SPEC``. The target fails when the proof fails or when the log shows no imported assertion.

``dv/mutants/known_survivors.txt`` holds the open survivors, one a line, with the row name and a one-line reason. A row stays on it until a test kills the row or ``eqy`` proves it equivalent. The bench of a survivor is kept under ``build/mutants_ci/<id>/tree/build`` so that other tests can be tried on it.

Build and run times
-------------------

The times below were measured on the shared 8-core build machine with a load average between 16 and 55 from other builds, with the shared ``ccache``.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Step
     - Time
   * - ``make unit-spc NPROC=4`` with 256 symbols, objects not in the cache
     - 176 s to build, 221 s with its 17 runs
   * - ``make unit-spc NPROC=2`` with 4,096 symbols (commit cc993a7), ``ccache`` off
     - 3,430 s to build, 3,933 s with its runs
   * - ``make mutants-ci``, first run with 256 symbols, three rows at once and a top-level testbench build of the runner beside it
     - 2,596 s
   * - ``make mutants-ci``, second run, unmutated objects in the cache
     - 390 s, of which 4 minutes for the unmutated benches and their runs
   * - ``make mutants-ci`` on commit e86f704 with ``mutants-proofs``, objects in the cache, beside three top-level builds
     - 430 s
   * - Top-level mutant (m01), every object in the cache
     - 622 s in Verilator, 42 s to compile
   * - Unmutated top-level testbench after a change of the testbench, two compile jobs, load average 30 to 40
     - 3,852 s, of which 872 s in Verilator

The rows whose test is on the top-level testbench stay out of ``make test``. With ``run.sh`` each of them needs its own build of the top-level testbench and a run of up to 900 s, and ``make mutants-top`` needs one build for all of them. ``make mutants`` runs the rows of the units in ``MUTANTS_UNITS``, the top-level rows included, each on its own copy, and fails like ``mutants-ci``.

Results
=======

The results below were obtained on the RTL of commit e86f704, the last change of ``rtl/`` when they were taken. Results on earlier RTL are given where a row was not run on this one.

Unit-bench rows
---------------

Every row ran through ``make mutants-ci`` (263 s, with the unmutated objects in the cache). The unmutated benches passed ``fv/random:101`` (20,000 items, 19,178 records), ``spc/random_a:101`` (9,699 records, 119 walks) and ``spc/walk_live:4`` (4,144 records, 6 walks). The runner found the lines of m13 and m25 moved (327 to 338 and 104 to 122), and the table now gives the new lines.

.. list-table::
   :header-rows: 1
   :widths: 7 16 14 63

   * - Row
     - Test
     - Result
     - Detail
   * - m09
     - ``random_a:101``
     - KILLED
     - Cycle 7,667, a ``COMMITTED`` value off for symbol 1 at sequence number 1,381. ``gap_in_order:2``, the row's first test, passed with the fault on an earlier RTL.
   * - m10
     - ``random_a:101``
     - KILLED
     - Cycle 7,991, a ``SYM_COMMIT`` of symbol 22 at sequence number 1,297 with no ``REPLAY`` record since the symbol's last walk.
   * - m11
     - ``walk_live:4``
     - KILLED
     - The bench's quiet check at cycle 210,971, with no record for 200,000 cycles after the last item.
   * - m13
     - ``random_a:101``
     - SURVIVED
     - Open, listed in ``dv/mutants/known_survivors.txt`` (see `Open survivors`_). The run has the same 9,699 records and 119 walks as the unmutated bench.
   * - m25
     - ``random_a:101``
     - KILLED
     - A checker assertion at cycle 17,000 (``sfh_spc_chk``, the oldest gap against the gaps in turn). The fault ends a walk at its first row while any gap is open.
   * - m27
     - ``fv/random:101``
     - KILLED
     - Cycle 4,171, a record value off in the low bits.
   * - m28
     - ``fv/random:101``
     - SURVIVED
     - Waived (see `Waivers`_).

Top-level rows
--------------

Every top-level row ran on the schema bench of the RTL of commit e86f704, with ``dv/mutants/schema.sh -c -j 4 rows`` on a bench built by the build step of ``make mutants-top`` (``tb-build`` in ``build/mutants_top/tree``). The bench took 2,445 s to build (670 s in Verilator and 1,732 s to compile with four jobs, most objects not in the cache, at a load average between 20 and 30 from other builds). The runs with no select passed every test of these rows in 6 minutes, and the 22 rows then took 7 minutes, four runs at a time, the ``eqy`` proof of m02 included.

No row has a result on the RTL of commit 009c9e1, the last change of ``rtl/`` when this chapter was updated. ``make mutants-top`` made its schema copy, which passes ``make lint-default``, and its build was stopped after Verilator and 36 of 193 compiled files. ``make mutants-top`` must still be run on that RTL.

Two rows were compared with their run on a copy of their own (``run.sh``), on the same RTL. m01 gives the same result and failure line as its own copy (``corruption_campaign:40``, 1,872 errors), and m18 gives the same failure line on its own copy as on the schema bench (``smoke:11``, 220 errors).

``make mutants-top-check`` on the RTL of commit 009c9e1 passed ``make lint-default`` on the copy and proved m01, m02, m06, m07 and m08 equal to their plain copies. Its proofs of the other rows and of the modules with no select were not finished, because ``sfh_out_gate`` holds the RAM of its decision queue, which ``memory_map`` turns into registers, and each of its proofs ran for more than 20 minutes. As a control, the proof fails for the plain copy of m06 and of m07 against the schema copy with no select.

.. list-table::
   :header-rows: 1
   :widths: 6 6 22 10 10 10 36

   * - Row
     - Unit
     - Test
     - f3e2b4f
     - 7c9efc4
     - e86f704
     - Detail (e86f704, schema bench)
   * - m01
     - ing
     - ``corruption_campaign:40``
     - SURVIVED
     - KILLED
     - KILLED
     - ``good VERDICT 1050+8 matches no good frame offered (1872 errors)``
   * - m02
     - ing
     - ``smoke:11``
     - SURVIVED
     - not run
     - EQUIVALENT
     - ``eqy`` proves ``sfh_ing_walk`` unchanged.
   * - m06
     - arb
     - ``dr02_reverse_fill:19``
     - SURVIVED
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m07
     - arb
     - ``gap_fill:14``
     - KILLED
     - not run
     - KILLED
     - ``sequence 41 neither delivered nor reported lost (7 errors)``
   * - m08
     - arb
     - ``bad_fcs_cut:17``
     - SURVIVED
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m14
     - out
     - ``hedge_waits_verdict:70``
     - SURVIVED
     - SURVIVED
     - SURVIVED
     - Waived (see `Waivers`_).
   * - m15
     - out
     - ``fill_commit_latency:22``
     - KILLED
     - not run
     - KILLED
     - Checker assertion ``dq_no_pop_when_empty`` (sfh_out_chk.sv) at cycle 29,440.
   * - m16
     - ing
     - ``smoke:11``
     - KILLED
     - not run
     - KILLED
     - ``seq 1 (sym 3) has no final record (197 errors)``
   * - m17
     - ing
     - ``random_a:12``
     - SURVIVED
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m18
     - ing
     - ``smoke:11``
     - KILLED
     - not run
     - KILLED
     - ``seq 72 expected sym 0 value 00000000e873f517, seen sym 0 value 0000000000000000 (kind 0) (220 errors)``
   * - m19
     - ing
     - ``random_a:12``
     - KILLED
     - not run
     - KILLED
     - ``bad VERDICT 93+7 matches no bad frame offered (1562 errors)``
   * - m20
     - ing
     - ``reset_mid:24``
     - SURVIVED
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m22
     - arb
     - ``late_fill:26``
     - SURVIVED
     - not run
     - KILLED
     - ``LOST 43+89 refused by the model (code -2) (759 errors)``
   * - m23
     - arb
     - ``agent_random:25``
     - KILLED
     - not run
     - KILLED
     - ``VERDICT at 26 with no kept message (66 errors)``
   * - m24
     - arb
     - ``gap_fill:14``
     - KILLED
     - not run
     - KILLED
     - ``LOST 41+2 refused by the model (code -2) (334 errors)``
   * - m29
     - out
     - ``smoke:11``
     - KILLED
     - not run
     - KILLED
     - ``hedge sym 2 expected value 00000000f5d90000 up 1, seen value 0000000000000000 up 1 (24 errors)``
   * - m30
     - out
     - ``smoke:11``
     - KILLED
     - not run
     - KILLED
     - ``seq 1 (sym 3) has no final record (197 errors)``
   * - m31
     - ing
     - ``agent_random:25``
     - not run
     - not run
     - KILLED
     - Checker assertion ``a_ready_high`` (sfh_ing_chk.sv) at cycle 29,440.
   * - m32
     - ing
     - ``random_a:12``
     - not run
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m33
     - arb
     - ``split_gap_lower_silent:44``
     - not run
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m34
     - spc
     - ``session_reset_in_gap:35``
     - not run
     - not run
     - SURVIVED
     - Open, see `Open survivors`_.
   * - m35
     - out
     - ``apb_in_reset:46``
     - not run
     - not run
     - KILLED
     - ``BWAIT reads 4294902230 after a write in reset, reset value 470 (2 errors)``
   * - m36
     - out
     - ``corruption_campaign:40``
     - not run
     - not run
     - KILLED
     - ``line 1 counter 0 reads 29, expected 829 (37 errors)``

m02 survived on commit f3e2b4f, and ``eqy`` proves it equivalent in ``sfh_ing_walk`` (210 partitions, the ``sat`` strategy at depth 3). Its note reads ``equivalent: sfh_ing_walk``, so the runner repeats the proof when the row survives its test.

The test of m01 was changed from ``random_a:12`` to ``corruption_campaign:40`` on an earlier RTL, because ``random_a`` offers no frame that misses the group filter and ``corruption_campaign`` draws corruption kind 8 (a destination port that misses the filter) and compares the line counters, ``GROUP_MISS`` among them, with the corruptions injected. m03, m04 and m05 left the table because ``sfh_arb.v`` no longer holds their lines (the statements moved to ``sfh_arb_seq.v`` and ``sfh_arb_keep.v``, two of them rewritten as ``assign``), and m21 because ``split_parent = g[1:0];`` now reads ``split_parent = g[SFH_GAP_ID_W-1:0];``.

The test of m14 is now ``hedge_waits_verdict:70``. It sends long cut-through frames on line A with a zero band, so that nearly every message would hedge, and a bad FCS on every 15th frame from frame 12. For every ``VERDICT`` record it takes the ``PROVISIONAL`` records of its frame that changed their symbol's value, and fails when a hedge of that symbol and value leaves no earlier than ``OUT_SKEW`` (24 cycles) before the record and more than 24 cycles before the ``VERDICT`` record, whether the frame is good or bad. It also fails when fewer than 20 frames had a record more than 48 cycles ahead of their ``VERDICT``, fewer than 10 good frames hedged, or fewer than 4 bad frames sent records. On the unmutated testbench it passes with 135 ``VERDICT`` records, 114 frames with a record more than 48 cycles ahead, 127 good frames hedged and 8 bad frames with records. Its first version failed there with no good frame hedged, because its record monitor declared the symbol and value with initial values inside an ``always`` block, where they are static and were taken only once. With the fault of m14 the test passes with the same counts. The fault of m14 cannot fail it, because the fault cannot change any hold decision (see `Waivers`_).

Open survivors
--------------

m13 is the only open survivor listed in ``dv/mutants/known_survivors.txt``. ``clast_seq_q`` of a walk context is read only while its ``cbuilt_q`` bit is set (``rp_last_seq`` for the ``SYM_COMMIT`` of a built walk, the row to resume from after a rewind, and the low bound of running walks), and the write that sets ``cbuilt_q`` also loads ``clast_seq_q``. The reset value is therefore never read, and no test can kill the row. ``eqy`` matches ``clast_seq_q`` in both trees and fails on the register's reset value. An ``eqy`` setup that leaves ``clast_seq_q`` and ``cbuilt_q`` unmatched was not run. Its ``sby`` strategy proves a partition by plain induction, and a state with ``cbuilt_q`` set and two different ``clast_seq_q`` values can stay unread for any number of cycles, so it cannot succeed. The proof needs the invariant that a set ``cbuilt_q`` bit implies equal ``clast_seq_q`` values as a helper assertion in a miter, which neither ``eqy`` nor ``mcy`` takes.

The top-level rows below survived on the schema bench (RTL of commit e86f704) and are listed in ``dv/mutants/known_survivors.txt``. None of them has a new test or a proof yet.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Reason and what it needs
   * - m06
     - The reset value of ``below_q`` changes. A gap becomes real only when it is allocated, and the allocation writes its row and its column of ``below_q``, which is read only between two real gaps. The reset value therefore looks unread. It needs a proof of that invariant, like m13.
   * - m08
     - A newly allocated gap starts with its report bit set. It needs a checker assertion in the arbiter that a ``GAP_SET`` never reports an entry in the held state.
   * - m17
     - The bytes above the beat pair in ``sfh_ing_store`` become ones. They lie past the last byte of the frame. It needs a checker assertion that the store writes zeros there, or a proof that they are never read.
   * - m20
     - The reset value of ``pos_q`` in ``sfh_ing_walk`` changes. Every frame loads ``pos_q`` in its header beats before a payload beat reads it, so the value looks unread. It needs a proof of that, or a test that sends a payload beat before any header beat after reset.
   * - m32
     - The walker starts a message at lane 0 of the current beat when the carried step equals ``LANES_S``. ``random_a:12`` gives no such step. It needs a test whose messages carry exactly one beat of step, for example a message that ends on the last lane of a beat.
   * - m33
     - A gap split off a parent is ordered against the other gaps as if the parent were every other gap. It needs a test that splits a gap while two other gaps are open and checks the order of their reports.
   * - m34
     - The reset value of ``session_based_q`` in ``sfh_spc_mirror`` changes. It needs a test with a session reset as the first event after reset, or a proof that the register is loaded before it is read.

Waivers
=======

At most two survivors may be waived, each with its reason in the ``note`` column. Two rows are waived.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - m14
     - The fault turns the hold bit of the gate from ``HEDGE_HOLD`` or ``PROVISIONAL`` into ``HEDGE_HOLD`` and ``PROVISIONAL``. The two give the same bit whenever the two terms agree. ``sfh_spc_decide`` assigns the kind ``PROVISIONAL`` and the class ``HEDGE_HOLD`` in the same branch and nowhere else, and ``make mutants-proofs`` proves with the SAT solver of Yosys that its outputs ``i_kind`` and ``i_hedge`` always agree on them, in both builds. The two fields then travel together through the issue register of ``sfh_spc`` (``fvi_kind``, ``fvi_hedge``, loaded on the same ``fire``), the stage registers of ``sfh_fv`` (``kind_q``, ``hedge_q``, shifted in the same loop) and the input register of ``sfh_out`` (``rec_kind_s1``, ``rec_hedge_s1``), and the gate only enqueues a record while ``rec_valid_s1`` is set. ``eqy`` cannot show this, because it cuts the design at the matched registers ``rec_kind_s1`` and ``rec_hedge_s1``, where the two fields are free.
   * - m28
     - Only bit 0 of the final sum of ``sfh_fv_prefix_add`` changes, and its one user, ``sfh_fv_loop``, keeps the sum from bit ``SFH_ALPHA_FRAC`` (24) up. ``eqy`` with the ``sat`` strategy on ``sfh_fv_loop`` proved 7,439 of its 7,440 partitions and failed only the partition of ``total``, the adder's sum, because it matches that net in both trees and bit 0 differs there. The row is therefore waived on this reasoning rather than proved.
