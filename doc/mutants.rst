==================
Planted RTL faults
==================

The mutant table ``dv/mutants/mutants.tsv`` holds one-line faults in the RTL of the seven units. Three draws gave 36 rows (30, 4 and 2). Six left the table under the rules below and one of them, m21, came back as a restored row, so the table has 31 rows (see `History of the table`_). These are deliberate test bugs. Each one is applied only to a copy of the tree under ``build/mutants/<id>/``, the testbench of its named test is built from that copy, and the test is run with its seed. A fault is caught when the test fails. The rows of the top-level testbench can also share one copy under ``build/mutants_top/``, each behind a run-time select of that copy (see `Top-level rows in one build`_). The product RTL never carries a mutant or a switch for one. ``make mutants-ci``, part of the test command, runs every row and prints the counts of the whole table.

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
     - Empty, ``waived:`` and the reason for a waived survivor, ``equivalent:`` and the module in which ``eqy`` proves the mutant equivalent, or ``equivalent: proofs/ID`` for a row proved by its own proof in ``dv/mutants/proofs/`` (see `Proofs of equivalent rows`_).

The table was committed before any run. A row leaves it only if it does not build or its line is gone, and later draws only add rows. The ``old`` and ``new`` text of a drawn row is never edited.

History of the table
--------------------

No row's ``old`` or ``new`` text has been edited since the draw. The changes below are all the table has seen.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Rows
     - Change
   * - m26
     - Left before any result, because it does not build (``fv_prev_q[1]`` lies outside the array, a ``SELRANGE`` error of ``unit-fv``).
   * - m12
     - Left when the walk chase replaced the read request logic of ``sfh_spc_replay.v`` and no line read as its ``old`` text. It had not run, because the named ``unit-spc`` tests failed on the unmutated tree at the time.
   * - m03, m04, m05
     - Left when their statements moved from ``sfh_arb.v`` into ``sfh_arb_seq.v`` and ``sfh_arb_keep.v``, two of them rewritten as ``assign``. All three had been killed on commit f3e2b4f.
   * - m21
     - Left when ``split_parent = g[1:0];`` was written ``split_parent = g[SFH_GAP_ID_W-1:0];``, after it had survived ``agent_random:25`` on commit f3e2b4f. A survivor may not leave the table by a rewording of its line, so the row is back under its own name, in a section of restored rows, with its drawn fault (the part select moved up by one bit) on the line that now picks the split parent: ``split_parent = g[SFH_GAP_ID_W:1];``.
   * - m31 to m36
     - Added by draws 2 and 3 (``draw.py --add``) to keep 30 drawn rows and half of them in control logic after m03, m04, m05 and m21 had left.
   * - m09, m10, m11, m13, m25
     - The ``file`` column followed the lines when ``sfh_spc.v`` and ``sfh_spc_replay.v`` were split into ``sfh_spc_decide.v``, ``sfh_spc_walk.v`` and ``sfh_spc_mirror.v``. Line numbers of every row follow moved lines.
   * - m01, m09, m14, m22
     - The ``test`` column changed to a test that exercises the fault: ``corruption_campaign:40`` for m01 (``random_a`` offers no frame that misses the group filter), ``random_a:101`` for m09 (``gap_in_order:2`` passed with it), ``hedge_waits_verdict:70`` for m14 and ``late_fill:26`` for m22 (``gap_fill`` loses no sequence number).
   * - m21, m32, m33, m34
     - The ``test`` column names the test written for the row (see `Results`_).
   * - m06, m13, m20, m28
     - The ``note`` column names the row's proof. m28 was waived before its proof.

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

``make mutants-ci`` runs the whole table and is part of the test command. It first runs ``mutants-proofs``. It then builds the unmutated ``unit-fv`` and ``unit-spc`` benches and one bench per row whose test is on a unit bench (``fv/`` or ``spc/``), two rows at a time with two compile jobs each (``MUTANTS_CI_JOBS``, ``MUTANTS_CI_BUILD_JOBS``), under ``build/mutants_ci``. The top-level rows then run on the schema bench under ``build/mutants_top``, as ``make mutants-top`` runs them. Last, ``dv/mutants/run.sh -c tally`` prints the result of every row of the table and the line ``whole table: N rows, N killed, N proved equivalent, N survived (N listed as known), N waived, N not run``. The target fails when a row does not run or has no result, when a row survives that is neither waived nor listed in ``dv/mutants/known_survivors.txt``, when a listed row is killed, and when more than two rows are waived. A killed row that survives after a change of the RTL or of its test therefore fails the target, and a listed row that a new test kills must leave the list, so that it stays killed from then on. A survivor noted as equivalent counts as proved only when its proof passes in the same run.

``make mutants-proofs`` runs the properties that back a waiver, and ``mutants-ci`` runs it first. ``dv/mutants/hold_class.sv`` is bound into ``sfh_spc_decide`` and states that a record is of kind ``PROVISIONAL`` exactly when its hedge class is ``HEDGE_HOLD``. ``dv/mutants/hold_class.ys`` proves it with the SAT solver of Yosys, in the default build and with ``SFH_NO_SPEC``. The target fails when the proof fails or when the log shows no imported assertion.

``dv/mutants/known_survivors.txt`` holds the open survivors, one a line, with the row name and a one-line reason. A row stays on it until a test kills the row or a proof shows it equivalent. The bench of a unit-bench survivor is kept under ``build/mutants_ci/<id>/tree/build`` so that other tests can be tried on it.

Proofs of equivalent rows
-------------------------

A row whose note reads ``equivalent: proofs/ID`` is proved by ``dv/mutants/prove.sh ID``. The script copies ``rtl/`` twice into ``build/mutants_proofs/ID/``, as ``gold/rtl`` unchanged and as ``gate/rtl`` with the row applied the way ``run.sh`` applies it, and runs the proof ``dv/mutants/proofs/ID.sby`` with SymbiYosys or ``ID.ys`` with Yosys in that folder. A row that leaves ``rtl/`` unchanged is not run. ``prove.sh OTHER:ID`` runs the proof of ID on the gate of row OTHER as a control, which must fail. The runner calls ``prove.sh`` when such a row survives its test, so the proof runs in every ``make mutants-ci``. Every proof below was also run against at least one control, and each control failed.

These proofs are made with SymbiYosys on a miter, or with the equivalence passes of Yosys, rather than with ``eqy``. ``eqy`` cuts both designs at every pair of matched registers and proves each partition alone, so the reset value of a register that is loaded again before it is read can never be proved unobservable there. A miter keeps the whole state of both sides, and the proof engine (``abc pdr``, or k-induction with helper assertions on the two sides' state) shows that the difference never reaches an output.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Row
     - Proof
   * - m06
     - The proof compares two flattened copies of ``sfh_arb_gaps`` with every register brought out as an output and ``sfh_arb_map`` cut away, so the ports of the map are compared and its ``search_dist`` is one input shared by both sides. From a reset in the first cycle, with ``rst_n`` and every other input free afterwards, every output and register must agree from the first clock edge on (``lim_q`` has no reset), and ``below_q`` must agree in the rows and columns of every entry that has left ``FREE`` since reset. At the ports of ``sfh_arb_gaps`` alone the row is not equivalent, because a fill whose ``fill_mask`` names an entry never used since reset would copy its reset row into a split. The one assumption, that a fill names only entries used since reset, is proved in the same run on a whole ``sfh_arb`` with free inputs, where ``fill_mask`` is ``ctx_fill`` of ``sfh_arb_xfer``, cleared by ``rst_n`` and loaded only from ``fill_keep`` of ``sfh_arb_keep``. The run is a k-induction of depth 4 (smtbmc with boolector) and takes about two minutes. Controls: m07, m22 and m33 fail it, and a scratch copy with ``ctx_fill_q`` reset to ones fails the ``sfh_arb`` part.
   * - m13
     - The proof compares two copies of ``sfh_spc_walk``, one with the row applied. Each copy drives its own copy of ``sfh_spc_decide``, which reads that walk's ``rp_built`` and ``rp_last_seq``. ``sfh_spc_decide`` is combinational and is the only reader of ``rp_last_seq`` in ``sfh_spc`` (``sfh_spc_replay`` only passes it on), so every other input of both units is left free and shared. The chase RAM of each walk is replaced by one free read word for both sides, and its address, enable and write ports are asserted equal. Both sides start from their reset state (written by ``sim -w``) with ``rst_n`` free in every cycle. Every walk output is asserted equal except ``rp_last_seq``, which is compared only while ``rp_built`` is set, and every output of the decision stage is asserted equal. SymbiYosys proves it with ``abc pdr`` after ``scorr`` in about 30 s. Controls: m09 and m11 (``sfh_spc_decide``) fail it, and so do two variants made only in a scratch copy.
   * - m20
     - The proof runs the gold and gate ``sfh_ing_walk`` side by side inside one copy of the rest of ``sfh_ing``, once with ``LINE`` 0 and once with ``LINE`` 2, which is sound because the row changes only ``sfh_ing_walk.v`` and the rest of ``sfh_ing`` then sees equal walk outputs. From a reset in the first cycle, with ``rst_n`` and every input of ``sfh_ing`` free afterwards, the outputs and registers of the two walks must agree from the first clock edge, and ``pos_q`` must agree at every payload beat that reads it. ``abc pdr`` finds the strengthening, that every frame loads ``pos_q`` in header beats 1 to 5, and the run takes about 140 s. After any reset the first beat taken is a first beat, so no input at the ports of ``sfh_ing`` sends a payload beat before the header beats that load ``pos_q``. Controls: m18, m19 and m32 fail it.
   * - m28
     - Only bit 0 of the sum of ``sfh_fv_prefix_add`` changes. ``dv/mutants/proofs/m28.ys`` flattens ``sfh_fv_loop`` on both sides, leaves the adder's sum (``total`` and ``u_add.sum``, listed in ``m28.unmatched``) unmatched, and proves every other net, every register and ``fv_s18`` equal with ``equiv_simple`` and ``equiv_induct`` in about 50 s. The control is the same script with an empty list of unmatched nets, which fails on bit 0 of the sum and on nothing else.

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
   * - ``make mutants-top`` alone on this RTL, objects in the cache, load average about 8
     - about 6 minutes, of which 227 s in Verilator
   * - ``make mutants-ci``, the whole table, inside the test command (``-j8``), objects in the cache, load average 7 to 11
     - 17.5 minutes from its start to the tally, of which 8.5 minutes for the schema bench's build beside the three top-level testbench builds and 3.5 minutes for the proofs of m06 and m20

With ``run.sh`` each top-level row needs its own build of the top-level testbench and a run of up to 900 s, and ``make mutants-top`` and ``make mutants-ci`` need one build for all of them. ``make mutants`` runs the rows of the units in ``MUTANTS_UNITS``, the top-level rows included, each on its own copy, and fails like ``mutants-ci``.

Results
=======

The results below come from one ``make mutants-ci`` on this RTL, run within the test command (``make -j8 -O lint test elab mutants-ci``) on the 8-core build machine beside other jobs, with the unmutated objects in the cache. The target took about 6 minutes of the 20-minute run. The unmutated unit benches passed ``fv/random:101``, ``spc/random_a:101`` and ``spc/walk_live:4``, and the schema bench passed every named top-level test with no select. It ended with ``whole table: 31 rows, 24 killed, 5 proved equivalent, 1 survived (1 listed as known), 1 waived, 0 not run``, m17 being the survivor then listed and now waived. A time in brackets in a checker message is in picoseconds of the 2,560 ps clock.

.. list-table::
   :header-rows: 1
   :widths: 6 6 24 12 52

   * - Row
     - Unit
     - Test
     - Result
     - Detail
   * - m01
     - ing
     - ``corruption_campaign:40``
     - KILLED
     - ``good VERDICT 1050+8 matches no good frame offered (1872 errors)``
   * - m02
     - ing
     - ``smoke:11``
     - EQUIVALENT
     - ``eqy`` proves ``sfh_ing_walk`` unchanged.
   * - m06
     - arb
     - ``dr02_reverse_fill:19``
     - EQUIVALENT
     - Proved by ``proofs/m06`` in 175 s. See `Proofs of equivalent rows`_.
   * - m07
     - arb
     - ``gap_fill:14``
     - KILLED
     - ``sequence 41 neither delivered nor reported lost (7 errors)``
   * - m08
     - arb
     - ``bad_fcs_cut:17``
     - KILLED
     - Checker assertion ``a_held_unreported`` (sfh_arb_chk.sv) at cycle 14,299.
   * - m09
     - spc
     - ``spc/random_a:101``
     - KILLED
     - ``seed 101: cycle 7667: COMMITTED record value: expected 0000ee6dc3b7, seen kind 0 sym 1 seq 1381 value 0000ee6e0000``
   * - m10
     - spc
     - ``spc/random_a:101``
     - KILLED
     - Checker of the unit bench (sfh_spc_chk.sv): ``REPLAY of row 1297 of symbol 22, applied up to 1297``.
   * - m11
     - spc
     - ``spc/walk_live:4``
     - KILLED
     - ``seed 4: cycle 210971: not quiet 200000 cycles after the last item``
   * - m13
     - spc
     - ``spc/random_a:101``
     - EQUIVALENT
     - Proved by ``proofs/m13`` in 33 s. See `Proofs of equivalent rows`_.
   * - m14
     - out
     - ``hedge_waits_verdict:70``
     - WAIVED
     - See `Waivers`_.
   * - m15
     - out
     - ``fill_commit_latency:22``
     - KILLED
     - Checker assertion ``dq_no_pop_when_empty`` (sfh_out_chk.sv).
   * - m16
     - ing
     - ``smoke:11``
     - KILLED
     - ``seq 1 (sym 3) has no final record (197 errors)``
   * - m17
     - ing
     - ``random_a:12``
     - SURVIVED
     - Waived, see `Waivers`_.
   * - m18
     - ing
     - ``smoke:11``
     - KILLED
     - ``seq 72 expected sym 0 value 00000000e873f517, seen sym 0 value 0000000000000000 (kind 0) (219 errors)``
   * - m19
     - ing
     - ``random_a:12``
     - KILLED
     - ``bad VERDICT 93+7 matches no bad frame offered (1556 errors)``
   * - m20
     - ing
     - ``reset_mid:24``
     - EQUIVALENT
     - Proved by ``proofs/m20`` in 211 s. See `Proofs of equivalent rows`_.
   * - m21
     - arb
     - ``split_gap_between_open_gaps:97``
     - KILLED
     - Checker assertion ``f_gap_below_expected`` (sfh_arb_chk.sv) at cycle 15,193.
   * - m22
     - arb
     - ``late_fill:26``
     - KILLED
     - ``LOST 43+89 refused by the model (code -2) (759 errors)``
   * - m23
     - arb
     - ``agent_random:25``
     - KILLED
     - ``VERDICT at 26 with no kept message (66 errors)``
   * - m24
     - arb
     - ``gap_fill:14``
     - KILLED
     - ``LOST 41+2 refused by the model (code -2) (334 errors)``
   * - m25
     - spc
     - ``spc/random_a:101``
     - KILLED
     - Checker of the unit bench (sfh_spc_chk.sv): ``oldest gap 0, the gaps in turn give 18446744073709551615``.
   * - m27
     - fv
     - ``fv/random:101``
     - KILLED
     - ``seed 101: cycle 4171: expected kind 0 sym 7 seq 7 value 00004e310000 hedge 0, seen kind 0 sym 7 seq 7 value 00004e31ffff hedge 0``
   * - m28
     - fv
     - ``fv/random:101``
     - EQUIVALENT
     - Proved by ``proofs/m28`` in 46 s. See `Proofs of equivalent rows`_.
   * - m29
     - out
     - ``smoke:11``
     - KILLED
     - ``hedge sym 2 expected value 00000000f5d90000 up 1, seen value 0000000000000000 up 1 (24 errors)``
   * - m30
     - out
     - ``smoke:11``
     - KILLED
     - Checker assertion ``dq_counts_agree`` (sfh_out_chk.sv).
   * - m31
     - ing
     - ``agent_random:25``
     - KILLED
     - Checker assertion ``a_ready_high`` (sfh_ing_chk.sv).
   * - m32
     - ing
     - ``message_end_last_lane:96``
     - KILLED
     - ``bad VERDICT 38+8 matches no bad frame offered (728 errors)``
   * - m33
     - arb
     - ``split_gap_below_open_gaps:96``
     - KILLED
     - Checker assertion ``f_keep_ordered`` (sfh_arb_chk.sv) at cycle 15,318.
   * - m34
     - spc
     - ``snapshot_before_first_frame:97``
     - KILLED
     - ``first session: 6 RESTORE records for 3 symbols restorable (4 errors)``
   * - m35
     - out
     - ``apb_in_reset:46``
     - KILLED
     - ``BWAIT reads 4294902230 after a write in reset, reset value 470 (2 errors)``
   * - m36
     - out
     - ``corruption_campaign:40``
     - KILLED
     - ``line 1 counter 0 reads 29, expected 829 (37 errors)``

The tests written for surviving rows are these. ``message_end_last_lane:96`` sends messages of unknown type whose lengths end them on the last lane of a beat (venue knob ``lane_end_ppm``), so that the walker's carried step equals one beat, for m32. ``snapshot_before_first_frame:97`` sets ``CTRL.INIT_STALE`` and sends, after the first frame of a session, a snapshot older than that frame (late) and one as of ``EXPECTED`` - 1 (restored), again after a session change and after a reset in the middle of a line A frame, for m34, whose fault starts out of reset as if the session's first row had been written, so that the first frame no longer sets the lowest snapshot that can restore. ``split_gap_below_open_gaps:96`` and ``split_gap_between_open_gaps:97`` open three gaps in entries 0 to 2, fill the middle of the lowest or the middle gap, and then fill the upper part together with the gap above it in one frame, for m33 and m21. m08 is killed by the arbiter checker assertions ``a_held_unreported`` and ``a_gap_set_not_held``: a gap entry in B-wait is never reported (section Gap table of the arbiter chapter), and with the fault its report bit is set at the open. Each of these tests passes on the product in every build it is listed for.

Earlier results
---------------

On commit f3e2b4f the first run of ``run.sh all`` gave 13 killed, 10 survived and 7 not run. The survivors m01 (no frame missed the group filter), m02, m06, m08, m14, m17, m20, m21, m22 and m28 were then open. On commit e86f704 the top-level rows ran on the schema bench with 14 killed, m02 proved equivalent and m06, m08, m17, m20, m32, m33 and m34 surviving. Two rows were compared with their run on a copy of their own then: m01 and m18 gave the same failure line on their own copies as on the schema bench.

``make mutants-top-check`` on the RTL of commit 009c9e1 passed ``make lint-default`` on the copy and proved m01, m02, m06, m07 and m08 equal to their plain copies. Its proofs of the rows in ``sfh_out_gate`` did not finish, because that module holds the RAM of its decision queue, which ``memory_map`` turns into registers, and each of its proofs ran for more than 20 minutes. On this RTL ``dv/mutants/schema.sh -j 3 check`` was run with the 21 top-level rows outside ``sfh_out_gate`` (m14, m15 and m29 were left out for that reason). It passed ``make lint-default`` on the copy and proved all 21 rows equal to their plain copies, m31 at the default ``LINE`` of ``sfh_ing``, and ``sfh_arb_gaps``, ``sfh_arb_sel``, ``sfh_ing_hdr``, ``sfh_ing_store``, ``sfh_ing_walk``, ``sfh_out_queue``, ``sfh_out_regs`` and ``sfh_spc_mirror`` with no select equal to ``rtl/``. The proofs of ``sfh_ing`` at ``LINE`` 2 for m31 and of ``sfh_ing`` with no select had not finished after an hour at a load average of about 10 and were not waited for.

Open survivors
--------------

No row is an open survivor, and ``dv/mutants/known_survivors.txt`` is empty. Every row is killed, proved equivalent or one of the two waived rows below.

Waivers
=======

At most two survivors may be waived, each with its reason in the ``note`` column, and ``make mutants-ci`` fails when more are. Two rows are waived.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Reason
   * - m14
     - The fault turns the hold bit of the gate from ``HEDGE_HOLD`` or ``PROVISIONAL`` into ``HEDGE_HOLD`` and ``PROVISIONAL``. The two give the same bit whenever the two terms agree. ``sfh_spc_decide`` assigns the kind ``PROVISIONAL`` and the class ``HEDGE_HOLD`` in the same branch and nowhere else, and ``make mutants-proofs`` proves with the SAT solver of Yosys that its outputs ``i_kind`` and ``i_hedge`` always agree on them, in both builds. The two fields then travel together through the issue register of ``sfh_spc`` (``fvi_kind``, ``fvi_hedge``, loaded on the same ``fire``), the stage registers of ``sfh_fv`` (``kind_q``, ``hedge_q``, shifted in the same loop) and the input register of ``sfh_out`` (``rec_kind_s1``, ``rec_hedge_s1``), and the gate only enqueues a record while ``rec_valid_s1`` is set. ``eqy`` cannot show this, because it cuts the design at the matched registers ``rec_kind_s1`` and ``rec_hedge_s1``, where the two fields are free. A miter of the whole path from ``sfh_spc_decide`` to ``sfh_out_gate`` was not tried, because ``sfh_spc`` and ``sfh_out`` hold their 4,096-symbol tables and queues in RAM.
   * - m17
     - The fault writes ones rather than zeros into the bytes of a frame's last message-path word that lie past its last byte (the trailing group of ``sfh_ing_store``). At the ports of ``sfh_ing`` the row is not equivalent: a bounded proof outside the repository found ``rd_data`` differing in those bytes. In ``sfh_msx`` the bytes can reach only the value fields of an item flagged of unknown type (a field whose window runs past the message body, or a type byte past it), and the length, offset and window of marker tokens, which ``sfh_msx_ext`` does not read. ``sfh_spc`` writes such an item into its replay row with action ``NOOP`` (``s1_noop``), never links it into a symbol's chain (``do_append`` is set only for other items), and its scan issues no ``NOOP`` row (``!rp_noop``), so the value fields never reach ``sfh_fv``. The waiver rests on this reading of the RTL. A miter of two copies of ``sfh_msx`` whose inputs differed only in those bytes, with the frame rules that ``sfh_arb_chk`` asserts on ``frm_*`` as assumptions, did not decide with ``abc pdr`` or k-induction within 15 minutes, and miters of its walker and of its extraction stage alone did not decide either. These miters are not part of the repository.
