=============================
Scheelite-FH synthesis
=============================

``sfh_top`` is synthesized for ASAP7 with the stock OpenROAD flow scripts. The netlist is then buffered and sized by the flow's resizer, as the flow would do before placement, and timed at the slow corner. Synthesis is hierarchical, so cells, area and failing paths can be assigned to the units. Each of the seven units can also be synthesized and timed as a design of its own, with the same settings, which takes a fraction of the memory and time of the whole block. Layout is not part of this step.

Running
=======

``make synth`` runs, in order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Contents
   * - ``syn-ram-check``
     - Cycle-by-cycle comparison of the ASAP7 RAM wrappers with the generic ones (see `Memory mapping`_)
   * - ``syn-default``, ``syn-no_lineb``, ``syn-no_spec``
     - Flow synthesis of one build, Yosys statistics of the netlist, buffering, sizing and timing in OpenROAD (``syn/repair.tcl``), summary of the build
   * - summary
     - ``build/syn/summary.txt``, written by ``syn/summarize.py``

``make syn-units`` synthesizes and times the units out of context (see `Out-of-context units`_), and ``make syn-top-BUILD`` builds the block from their buffered netlists, buffers and sizes it as a whole and times it (see `Stitched block`_).

``FLOW_HOME`` must point to the flow scripts. Each build runs in ``build/syn/BUILD`` with ``NUM_CORES`` set from ``SYN_CORES`` (2 unless given), and builds run one after another. A missing tool, a failing flow step, an error in the OpenROAD log, an unparsed report line or a missing report section stops ``make synth`` with an error. One build can be run on its own with ``make syn-BUILD``.

.. list-table::
   :header-rows: 1

   * - Build
     - Defines
     - Note
   * - ``default``
     - none
     -
   * - ``no_lineb``
     - ``SFH_NO_LINEB``
     - ``u_ing_b`` and its ports are removed
   * - ``no_spec``
     - ``SFH_NO_SPEC``
     - Speculation is removed from ``u_spc``

Out-of-context units
====================

``make syn-units`` runs each unit as a design of its own, in every build that changes it, one build after another.

.. list-table::
   :header-rows: 1

   * - Target
     - Units
   * - ``syn-units-default``
     - ``sfh_ing``, ``sfh_arb``, ``sfh_sym``, ``sfh_msx``, ``sfh_fv``, ``sfh_out``, ``sfh_spc``, ``sfh_ing`` with ``LINE`` of 2 (``ing_r``)
   * - ``syn-units-no_lineb``
     - none
   * - ``syn-units-no_spec``
     - ``sfh_spc``

A unit takes its own file list and ``rtl/common/common.f``, with the same RAM mappings, flow settings, SDC and ``syn/repair.tcl`` as the whole block, in ``build/syn/units/BUILD/UNIT``. ``sfh_ing`` is built with its default ``LINE`` of 0, which is the logic of ``u_ing_a`` and ``u_ing_b``. ``u_ing_r`` has a ``LINE`` of 2, which adds the recovery checks and halves the frame FIFO, so it is built as the unit ``ing_r`` from the same RTL with the flow's ``VERILOG_TOP_PARAMS`` set to ``LINE 2``. Its module keeps the name ``sfh_ing``. Yosys runs under a lock (``build/syn/units/yosys.lock``), so unit runs never hold more than one Yosys between them, while the buffering of one unit overlaps the synthesis of the next. ``SYN_UNIT_CORES`` (1 unless given) sets the OpenROAD threads of each run.

The flow's own make is called with ``-j1``. Its netlist and SDC are two targets of one recipe, so under a parallel make it would start Yosys twice on the same files.

Only ``sfh_spc`` contains ``SFH_NO_SPEC``. ``SFH_NO_LINEB`` appears only in ``rtl/top/sfh_top.v``, where it removes ``u_ing_b`` and its ports and ties the line B inputs of ``u_arb`` to zero. No unit file and no include file tests it, so every unit would synthesize the same RTL as in ``default``. The ``no_lineb`` build therefore has no units of its own, and ``make syn-units-no_lineb`` only says so. Hierarchical synthesis keeps ``u_arb`` as one module and does not propagate the tied inputs into it, so its netlist is the same in both builds.

``make syn-units-tagged SYN_UNIT_SOURCE=DIR SYN_UNIT_TAG=NAME`` times ``sfh_spc`` of another copy of the RTL (the folder ``DIR`` holds its ``rtl/``) in the ``default`` and ``no_spec`` builds, in ``build/syn/units/NAME-BUILD/spc``.

Besides its reports, ``syn/repair.tcl`` writes the unit's netlist after ``repair_timing`` to ``buffered.v``, which `Stitched block`_ reads. The unit's ``timing.done`` depends on ``syn/repair.tcl`` and its ``summary.txt`` on ``syn/summarize.py``, so a change to the summary does not run the resizer again.

``syn/summarize.py --units`` writes ``summary.txt`` beside each unit and a table per build in ``build/syn/units/BUILD/summary.txt``. It stops with an error on a missing file or report section, an unparsed line, a Yosys and OpenROAD cell count or area that disagree, module cells that do not add up to the unit's, or a worst endpoint slack that differs from the design's.

Stitched block
==============

``make syn-top-BUILD`` builds ``sfh_top`` from the buffered unit netlists, buffers and sizes the block as a whole and times it, so that the paths between units are checked against the clock and not only against the port budgets. It runs in ``build/syn/top/BUILD``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Contents
   * - Units
     - ``summary.txt`` of every unit the build needs (see below), which synthesizes and buffers any unit that is out of date
   * - ``sfh_top``
     - The flow's Yosys step on ``sfh_top`` with ``SYNTH_BLACKBOXES`` set to the seven unit modules, so only ``u_rst_sync``, tie cells and wiring are mapped
   * - ``syn/stitch.py``
     - Points each unit instance at its buffered netlist and drops the instance parameters, which OpenSTA does not read. The netlist of ``u_ing_r`` is renamed ``sfh_ing_ing_r`` because ``u_ing_a`` and ``u_ing_b`` already use ``sfh_ing``.
   * - ``syn/top.tcl``
     - Reads the Liberty files of both corners, the LEFs and the netlists, links ``sfh_top`` flat and times it with ``syn/constraint.sdc``. It then runs ``repair_design -pre_placement`` and ``repair_timing -setup`` on the whole block, with the options and cell exclusions of ``syn/repair.tcl``, and times it again.
   * - summary
     - ``syn/summarize.py --top`` writes ``build/syn/top/BUILD/summary.txt``

A build takes the units listed for it in `Out-of-context units`_ from its own folder and every other unit from ``build/syn/units/default``. The ``no_lineb`` block has no ``u_ing_b``.

Each unit was buffered with open ports. Its outputs were sized for no load and its inputs were taken as ideal drivers, so a net between units that reaches many loads is neither buffered nor sized by either unit run. The block repair buffers those nets, among them the synchronized reset from ``u_rst_sync``, and may size any cell of the block. ``eliminate_dead_logic`` is not run on the block, so it keeps every cell of the unit runs.

``syn/top.tcl`` reports the block twice, as stitched and after the block repair. Each time it gives the cells, area and macros of each top-level instance, the worst setup slack and failing endpoints of each instance (an endpoint belongs to the instance of its pin, and an output port to ``port``), the worst and total negative slack of the block and the count of maximum slew and capacitance violations. A cell that the block repair adds counts under the instance that its name begins with, or under ``.`` when its name has no instance prefix. After the repair it also reports the ten worst paths and, for every pair of instances joined by a net of ``sfh_top``, the worst path that passes through one of those nets and ends in the receiving instance. A top-level input port counts as the instance ``port``. The nets are collected from the stitched netlist and looked up by name after the repair. A net that is no longer found is left out, and a pair with no net left stops the script with an error. ``syn/summarize.py --top`` stops with an error on a missing or unparsed line, when the stitched cells or area of an instance differ from those after ``repair_timing`` in the unit's own run, or when the worst endpoint slack differs from the block's.

Flow settings
=============

``syn/config.mk`` is the one flow configuration, selected per build by ``SFH_BUILD``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``, ``--unroll-limit 100000``
     - Some units loop over the 4,096 symbol flops
   * - ``--no-implicit-memories``
     - Only the RAM wrappers hold memories. Every other array (pipeline arrays, FIFOs up to 2,752 bits, the sym stash) becomes flops, and the flow's 4,096-bit memory limit is not reached by an array that was never meant to be a RAM.
   * - ``syn/canonicalize.tcl``
     - ``memory_map -rom-only`` turns case tables into logic. The reciprocal seed table (1,024 x 15 bits) is otherwise inferred as a 15,360-bit ROM and refused by the memory limit.
   * - ``SYNTH_HIERARCHICAL = 1``, ``SYNTH_MINIMUM_KEEP_SIZE = 0``
     - Every module keeps its hierarchy, so per-unit figures need no estimate
   * - ``SYNTH_ARGS = -noabc``, empty ``ADDER_MAP_FILE``
     - The flow's own ABC pass maps the logic
   * - ``CORNER = WC``, ``CORNERS = WC BC``
     - Synthesis and timing use the slow corner
   * - ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``
     - Settings for the fake memory macros

The memory limit itself (``SYNTH_MEMORY_MAX_BITS``, 4,096 bits) is left at its default.

Constraints
===========

``syn/constraint.sdc`` holds one clock and the port budgets.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``clk``
     - 2,560 ps (390.625 MHz)
   * - Input delay on every input except ``clk`` and ``rst_n``
     - maximum 768 ps (30 % of the period), minimum 128 ps
   * - Output delay on every output
     - maximum 768 ps, minimum 0 ps
   * - ``rst_n``
     - False path

A unit synthesized on its own gets the same SDC, so every input of the unit except ``clk`` and ``rst_n`` has an input delay of 768 ps and every output an output delay of 768 ps. A path from a unit input to a flop has 1,792 ps less the setup time, a path from a flop to a unit output has 1,792 ps, and a path from an input straight to an output has 1,024 ps. These budgets are the block's port budgets, applied at every unit boundary. They are not derived from the driving or receiving unit, so a path that crosses two units is only checked against the two budgets, and the whole block must be timed to check it in full. Configuration inputs, which come from registers of ``u_out``, get the same 768 ps.

``rst_n`` is asynchronous to ``clk`` and only reaches ``u_rst_sync``, so it has no timing relationship to check. Out of context, ``rst_n`` is the unit's port and has the same false path. The synchronized reset tree is only built at placement, so ``syn/repair.tcl`` disables recovery and removal checks and times data pins only.

Buffered timing
===============

``syn/repair.tcl`` runs in OpenROAD through the flow's ``run`` target, with the same configuration, Liberty files and SDC as synthesis. It reads the synthesized database (``1_synth.odb``) and applies the resizer in two steps.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Step
     - Contents
   * - ``eliminate_dead_logic``
     - Removes cells whose outputs have no load
   * - ``repair_design -pre_placement``
     - Buffers every net over its maximum slew, capacitance or fanout and sizes the drivers
   * - ``repair_timing -setup``
     - The setup repair of the flow's floorplan step, with the moves ``unbuffer``, ``sizeup``, ``swap`` and ``vt_swap`` and no last-gasp pass

The worst setup slack and the number of failing endpoints of every hierarchy path, the ten worst paths (one per endpoint) and the worst path of the fair-value update loop (through ``fv_prev_s17`` of ``u_fv``) are reported after each of the two steps. Out of context, the loop is reported for ``sfh_fv`` only, through its own ``fv_prev_s17``. An endpoint belongs to the unit of its pin. A cell added by the resizer belongs to the unit of the cell that drives it, or, behind an input port or a tie cell, of the cells it drives. Logic depth is the number of cells on a path after the launching flop or port, buffers included.

``syn/summarize.py`` writes the figures of a build to ``build/syn/BUILD/summary.txt``, and ``make synth`` collects every build in ``build/syn/summary.txt``. Per unit it gives the cells after synthesis and after repair, area, macros, worst setup slack after each step and failing endpoints, followed by the slack of every RAM wrapper and the ten worst paths. It stops with an error when the Yosys and OpenROAD cell counts or areas disagree, or when the cells and macros of the units do not add up to the design's.

Nothing is placed, so nets carry pin capacitance only (ASAP7 has no wire-load model) and the clock is ideal. The slacks are optimistic by the wire delay of each net, so a path that fails here will also fail after placement.

Memory mapping
==============

``syn/asap7/sfh_ram_sp.v`` and ``syn/asap7/sfh_ram_1r1w.v`` replace the generic wrappers in synthesis. They have the same module names, parameters, ports and behaviour. An array of 4,096 bits or fewer stays a flop array. A larger array is tiled from one macro type, fakeram for ``sfh_ram_sp`` and fakeregfile for ``sfh_ram_1r1w``.

The macro type is chosen at elaboration by the smallest total footprint, counting each macro's LEF size plus the 2 um placement halo on every side. Row tiles are selected by the high address bits, and column tiles are placed side by side. Where a word is at most half the register-file width, two or four words share one macro row and are written through the write mask, which divides the macro count by the same factor. The row and word selects of a read are registered, and the output multiplexer follows the macros, so the read latency stays at one cycle.

The wrappers do not rely on a macro holding its output. A fakeram output changes on a write and neither macro type defines its output after a cycle without a read, so each wrapper holds the last read word in its own register and selects it after a cycle without a read. A register-file read and write of the same word at the same clock edge is assumed to return the old word.

.. list-table::
   :header-rows: 1

   * - Instance
     - Size
     - Macros
   * - ``u_fv`` state banks (2)
     - 4,096 x 274
     - 160 x ``fakeregfile_128x64`` each
   * - ``u_fv`` exp tables (3)
     - 1,024 x 25
     - 4 x ``fakeram7_256x32`` each
   * - ``u_ing_a`` and ``u_ing_b`` frame FIFO banks (2 per line)
     - 1,024 x 64
     - 8 x ``fakeregfile_128x64`` each
   * - ``u_ing_r`` frame FIFO banks (2)
     - 512 x 64
     - 4 x ``fakeregfile_128x64`` each
   * - ``u_ing_a`` and ``u_ing_b`` descriptor entries
     - over 4,096 bits
     - 6 x ``fakeregfile_128x64`` (2 rows, 3 columns)
   * - ``u_out`` hysteresis table
     - 4,096 x 129
     - 96 x ``fakeregfile_128x64``
   * - ``u_out`` decision queue
     - 1,024 x 65
     - 16 x ``fakeregfile_128x64``
   * - ``u_out`` record queue
     - 64 x 128
     - 2 x ``fakeregfile_64x64``
   * - ``u_spc`` chain pointers (2)
     - 4,096 x 26
     - 16 x ``fakeregfile_128x64`` each, two words per row
   * - ``u_spc`` replay banks (2)
     - 4,096 x 128
     - 16 x ``fakeram_256x128`` each
   * - ``u_spc`` replay links
     - 8,192 x 13
     - 16 x ``fakeregfile_128x64``, four words per row
   * - ``u_spc`` touched list and undo log
     - 512 x 12, 512 x 26
     - 1 and 2 x ``fakeregfile_128x64``
   * - ``u_sym`` locator banks (2)
     - 512 x 180
     - 6 x ``fakeram_256x64`` each

The ``default`` build of an earlier RTL commit held 565 macros (see `Synthesis before buffering`_). The macros of each unit on the current RTL are given in `Units after buffering`_.

``syn/asap7/sim/run_ram_check.sh`` (``make syn-ram-check``) simulates both wrappers in Icarus against the generic ones for twelve sizes, covering every branch (flops, single and multiple rows and columns, folded words, a depth that is not a power of two, each register-file type). The first ``DEPTH`` cycles write every word, and 6,000 random cycles follow, with same-address reads and writes forced on a quarter of the register-file reads. The read data of every cycle must match, at least 4,000 cycles must return defined data, and the macro type and count must equal the expected ones in the script. The macro models are written by ``syn/asap7/sim/gen_macro_models.py`` from the platform's macro list, because the platform's own Verilog views have a different pin list and write by OR. The models drive X wherever the macro output is not defined. Three deliberate test bugs applied to copies of the wrappers (no output hold, wrong write-lane mask, hold select on writes) each made the check fail. ``make syn-ram-check`` passes on the RTL of commit 439b0ac.

Results
=======

The target is a setup slack of at least 0 ps on every path at the slow corner, with the 2,560 ps clock and the port budgets above. Unless stated otherwise, the figures below were measured on the RTL of commit 56b9a1b. Apart from ``sfh_spc`` and constants added to ``sfh_params.vh``, that RTL is the same as that of commit 752d4bb, which holds the read-ahead decision stage of ``sfh_spc``.

Units after buffering
---------------------

The table gives each unit's figures after ``repair_design`` and ``repair_timing``. Slack and total negative slack are for the unit as a design of its own. Depth is the number of cells on the unit's worst path after the launching flop or port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Cells after synthesis
     - Cells after repair
     - Area (um2)
     - Macros
     - Worst slack (ps)
     - TNS (ps)
     - Failing endpoints
     - Depth
     - Make target
   * - ``sfh_ing``
     - ``default``
     - 20,698
     - 24,104
     - 8,924.2
     - 22
     - 580.5
     - 0.0
     - 0
     - 31
     - ``syn-units-default``
   * - ``sfh_arb``
     - ``default``
     - 43,821
     - 48,792
     - 6,229.7
     - 0
     - 537.4
     - 0.0
     - 0
     - 15
     - ``syn-units-default``
   * - ``sfh_sym``
     - ``default``
     - 39,871
     - 44,257
     - 14,788.0
     - 12
     - 853.6
     - 0.0
     - 0
     - 7
     - ``syn-units-default``
   * - ``sfh_msx``
     - ``default``
     - 85,239
     - 93,009
     - 10,447.9
     - 0
     - 599.4
     - 0.0
     - 0
     - 30
     - ``syn-units-default``
   * - ``sfh_fv``
     - ``default``
     - 90,641
     - 108,765
     - 106,588.2
     - 332
     - 772.1
     - 0.0
     - 0
     - 41
     - ``syn-units-default``
   * - ``sfh_out``
     - ``default``
     - 90,203
     - 106,218
     - 45,741.9
     - 114
     - 663.7
     - 0.0
     - 0
     - 11
     - ``syn-units-default``
   * - ``sfh_spc`` (read-ahead, 752d4bb)
     - ``default``
     - 365,101
     - 422,228
     - 112,189.9
     - 99
     - 2.7
     - 0.0
     - 0
     - 62
     - ``syn-units-default``
   * - ``sfh_ing`` (``ing_r``, ``LINE`` of 2)
     - ``default``
     - 32,618
     - 36,389
     - 6,869.7
     - 8
     - 356.3
     - 0.0
     - 0
     - 17
     - ``syn-units-default``
   * - ``sfh_spc`` (read-ahead, 752d4bb)
     - ``no_spec``
     - 263,198
     - 285,131
     - 78,573.6
     - 33
     - 0.3
     - 0.0
     - 0
     - 67
     - ``syn-units-no_spec``

Every unit that finished meets the target. The closest are ``sfh_spc`` with 0.3 ps in ``no_spec`` and 2.7 ps in ``default`` (see `Speculation controller`_), and ``ing_r`` with 356.3 ps. ``ing_r`` was synthesized on the RTL of commit 752d4bb, whose ``sfh_ing`` is the same as that of 56b9a1b. It keeps its descriptor entries in flops, which is why it has more cells and fewer macros than ``sfh_ing`` with a ``LINE`` of 0. The buffering and timing step of the six units was run a second time with ``syn/repair.tcl`` writing ``buffered.v``, from the same synthesized netlists, and gave the same figures. Before buffering, ``sfh_fv`` (-8,586.9 ps) and ``sfh_out`` (-2,070.2 ps) failed through unbuffered nets only, and ``repair_design`` alone brings both above 0 ps. ``repair_timing`` finds no violation to repair in any unit but ``sfh_spc``.

The worst path of most units starts at an input port, where the 768 ps input budget applies, and several of those inputs are configuration registers of ``u_out`` (``cfg_hdr_len``, ``cfg_type_off``). The worst path of ``sfh_arb`` runs from the line A head (``a_hd_avail``) through the word compare of ``u_xfer`` to the FIFO read enables (``a_rd_en``, ``b_rd_en``, ``r_rd_en``), 15 cells and 486.6 ps with no flop in the unit. In the block this path adds to the ingress logic that drives ``a_hd_avail`` and to the read-enable setup of the frame FIFO macros in ``u_ing_*``, which only the whole-block run can check.

The update loop of ``sfh_fv`` (from the ``fv_prev_s17`` select, ``fv_ready_q``, through the multiply-add to ``fv_s18``) has 893.6 ps of slack at a depth of 37 cells.

Worst paths
-----------

Every unit's worst path after ``repair_timing`` is listed below. ``summary.txt`` of each unit lists its ten worst paths.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Slack (ps)
     - Depth
     - Start point
     - End point
   * - ``sfh_ing``
     - ``default``
     - 580.5
     - 31
     - ``cfg_hdr_len[1]``
     - ``u_desc/free_words[9]$_DFF_PN0_/D``
   * - ``sfh_arb``
     - ``default``
     - 537.4
     - 15
     - ``a_hd_avail[1]``
     - ``r_rd_en``
   * - ``sfh_sym``
     - ``default``
     - 853.6
     - 7
     - ``sweep_active``
     - ``in_ready``
   * - ``sfh_msx``
     - ``default``
     - 599.4
     - 30
     - ``cfg_type_off[0]``
     - ``u_ext/type_cond_s2[1]$_DFFE_PP_/D``
   * - ``sfh_fv``
     - ``default``
     - 772.1
     - 41
     - ``u_mprice/weight_s12[19]$_SDFF_PP0_/Q``
     - ``u_mprice/dprod_high_s13[42]$_DFF_P_/D``
   * - ``sfh_out``
     - ``default``
     - 663.7
     - 11
     - ``paddr[7]``
     - ``pready``
   * - ``sfh_spc`` (read-ahead)
     - ``default``
     - 2.7
     - 62
     - ``u_mirror/gap_first_q[195]$_DFFE_PN0P_/QN``
     - ``u_ahead/beyond_q$_DFF_PN0_/D``
   * - ``sfh_ing`` (``ing_r``)
     - ``default``
     - 356.3
     - 17
     - ``cfg_hdr_len[1]``
     - ``s_tready``
   * - ``sfh_spc`` (read-ahead)
     - ``no_spec``
     - 0.3
     - 67
     - ``u_mirror/gap_first_q[253]$_DFFE_PN0P_/QN``
     - ``u_ahead/beyond_q$_DFF_PN0_/D``

Speculation controller
----------------------

Two versions of ``sfh_spc`` were run out of context in the ``default`` build: the read-ahead decision stage of commit 752d4bb (``make syn-units-default``) and the single-cycle decision of commit 56b9a1b (the ``default`` target of ``make syn-units-tagged SYN_UNIT_TAG=single``, with ``SYN_UNIT_SOURCE`` holding an export of that commit, run on its own as ``build/syn/units/single-default/spc/summary.txt``). Both reused the netlists of earlier flow synthesis runs on the same RTL and settings.

.. list-table::
   :header-rows: 1

   * - Figure
     - Read-ahead (752d4bb)
     - Single-cycle (56b9a1b)
   * - Cells after synthesis
     - 365,101
     - 348,790
   * - Area after synthesis (um2)
     - 105,649.3
     - 104,142.8
   * - Macros
     - 99
     - 99
   * - Worst setup slack before buffering (ps)
     - -118,861.8
     - -231,751.1
   * - Buffers added by ``repair_design``
     - 61,212 in 58,923 nets (area +6.6 %)
     - 58,706 in 55,474 nets (area +6.4 %)
   * - Worst setup slack after ``repair_design`` (ps)
     - -62.7 (1 failing endpoint)
     - -290.5 (941 failing endpoints, total -140,693.9)
   * - Cells after ``repair_timing``
     - 422,228
     - not reached
   * - Area after ``repair_timing`` (um2)
     - 112,189.9
     - not reached
   * - Worst setup slack after ``repair_timing`` (ps)
     - 2.7 (no failing endpoint, depth 62)
     - not finished

The read-ahead ``sfh_spc`` meets the target by 2.7 ps. The read-ahead stage adds 16,311 cells (4.7 %) and 1,506.5 um2 (1.4 %) before buffering and no macro. After ``repair_design``, the single-cycle version fails by 290.5 ps at 941 endpoints, in ``u_replay`` and its banks and ``u_chase`` (-213.8 to -290.5 ps) and in its own cells (-6.1 ps). Its worst paths run through 76 to 77 cells from ``u_frame/phase_q[0]`` to the chip enables of the replay bank macros. The read-ahead stage removes all of these, and its own worst path fails by only 62.7 ps at that step. The ``repair_timing`` step of the single-cycle version did not finish. Its log ends at -195.5 ps after 40 passes, no process of the run remains and its time report is empty, so it has no figure after ``repair_timing``. ``u_state`` holds 339,784 of the 422,228 cells.

After ``repair_timing``, the worst setup slack of each part of the read-ahead ``sfh_spc`` is:

.. list-table::
   :header-rows: 1

   * - Instance
     - Worst slack (ps)
   * - ``u_ahead``
     - 2.7
   * - ``u_replay``
     - 90.6
   * - ``u_replay/u_walk``
     - 119.5
   * - ``u_replay/u_bank_odd``, ``u_replay/u_bank_even``
     - 175.6, 177.8
   * - ``u_replay/u_walk/u_chase``
     - 285.7
   * - ``sfh_spc`` own cells
     - 356.3
   * - ``u_state``
     - 424.3
   * - ``u_mirror``
     - 469.8
   * - ``u_ahead/u_ptr_r``, ``u_replay/u_link``, ``u_ahead/u_ptr_l``
     - 713.5, 719.1, 861.3
   * - ``u_frame`` and its RAMs, ``u_pick``
     - 1,054.5 or more

The worst path starts at the first sequence of a gap in ``u_mirror`` (``gap_first_q``) and ends at ``u_ahead/beyond_q``. After ``repair_design`` it failed by 62.7 ps at 64 cells (from bit 61 of gap 3), and ``repair_timing`` sized up 12 cells and swapped the pins of 7 to leave 2.7 ps at 62 cells (from bit 3 of gap 3). The path passes through ``oldest_c`` of ``sfh_spc_mirror``, which walks the four gaps in turn and keeps the lower of each 64-bit compare, and then through the 64-bit compare of ``cand_seq`` or ``rp_seq`` against ``oldest_c`` in ``sfh_spc_ahead``. With no wire delay in these figures, this path is expected to fail after placement. The suggested fix is to compare the candidate against the first sequence of every open gap in parallel and OR the results, together with the case of no open gap, in which ``oldest_c`` is all ones. The result is the same, and four chained compare and select stages become one compare and an OR. The next nine paths run from the row register of ``u_replay/u_walk/u_chase`` to ``p1_seq_q`` of ``u_replay`` and ``crow_seq_q`` of ``u_walk``, with 90.6 to 121.2 ps of slack at 54 to 57 cells, so they are the next to watch.

In the ``no_spec`` build (``make syn-units-no_spec`` on the RTL of commit 752d4bb), ``sfh_spc`` has 263,198 cells and 33 macros after synthesis and meets the target by 0.3 ps after ``repair_timing``. Its worst path is the same one, from ``gap_first_q`` of ``u_mirror`` to ``u_ahead/beyond_q``, at 67 cells. It had 124.1 ps of slack before buffering and failed by 129.1 ps after ``repair_design``, and ``repair_timing`` sized up 37 cells and swapped the pins of 4. The next path has 392.6 ps of slack (from the input ``in_data[29]`` to ``u_ahead/s1_back_q[62]``, 33 cells). The fix suggested above applies to both builds.

The buffering and timing step took 38.4 minutes at a peak of 2.5 GB, of which ``repair_design`` took 390 s and ``repair_timing`` 45 s. A first run of the same step, while the host had no free memory, took 1,418 s for ``repair_design`` and was ended by the host's out-of-memory handling after 12 minutes in ``repair_timing``. The resizer is therefore slowed mainly by the host, and otherwise by the size of the unit rather than by the read-ahead stage. In the first run, about 15 minutes passed before ``repair_design`` reported its first net. Stack samples in that time were in the resizer's early sizing round, in full updates of the required times and in invalidating the arrival times below each resized driver. The unit has three nets far above the rest, and the single-cycle version has the same three with almost the same loads:

.. list-table::
   :header-rows: 1

   * - Net
     - Loads, read-ahead
     - Loads, single-cycle
   * - ``clk``
     - 34,200
     - 34,146
   * - ``rst_n``
     - 31,379
     - 31,331
   * - Tie-high net in ``u_state``
     - 28,711
     - 28,675
   * - Largest other net
     - 1,490
     - 1,687

The tie-high net drives the unused asynchronous set of every flop with a reset in ``u_state``. ASAP7's only flop with an asynchronous reset (``DFFASRHQNx1``) also has an asynchronous set, and Yosys ties that set high. The flow's floorplan step splits such nets with ``repair_tie_fanout``, which ``syn/repair.tcl`` does not run. ``clk`` is not buffered here because the clock is ideal. In ``make syn-units-tagged``, ``repair_design`` of the single-cycle version took 342 s.

Whole block
-----------

``make syn-top-default`` stitched the buffered netlists of `Units after buffering`_ (read-ahead ``sfh_spc`` of commit 752d4bb, every other unit as measured there) under ``sfh_top`` of commit 752d4bb, buffered and sized the block as a whole and timed it. The run took 23.1 minutes at a peak of 6.2 GB, of which the block repair took 15.2 minutes (``repair_design`` 721 s, ``repair_timing`` 93 s). A first run, whose crossing report looked up each driver pin by name and was stopped because that was too slow, gave the same figures up to that report.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells stitched
     - Cells after block repair
     - Area after block repair (um2)
     - Macros
     - Worst slack stitched (ps)
     - Worst slack after block repair (ps)
     - Failing endpoints stitched
     - Failing endpoints after block repair
   * - ``u_ing_a``, ``u_ing_b``
     - 24,104 each
     - 25,102, 25,109
     - 8,985.3, 8,986.3
     - 22 each
     - 753.8
     - 741.5
     - 0
     - 0
   * - ``u_ing_r``
     - 36,389
     - 37,081
     - 6,880.1
     - 8
     - 572.4
     - 558.3
     - 0
     - 0
   * - ``u_arb``
     - 48,792
     - 49,335
     - 6,248.7
     - 0
     - 534.3
     - 537.0
     - 0
     - 0
   * - ``u_msx``
     - 93,009
     - 94,596
     - 10,479.1
     - 0
     - 1,091.2
     - 1,066.2
     - 0
     - 0
   * - ``u_sym``
     - 44,257
     - 45,166
     - 14,772.1
     - 12
     - 1,484.7
     - 1,435.7
     - 0
     - 0
   * - ``u_spc``
     - 422,228
     - 434,956
     - 112,740.8
     - 99
     - -628.8
     - 0.3
     - 7
     - 0
   * - ``u_fv``
     - 108,765
     - 121,948
     - 107,504.6
     - 332
     - -1,542.1
     - 772.1
     - 2,271
     - 0
   * - ``u_out``
     - 106,218
     - 113,035
     - 46,220.4
     - 114
     - 683.8
     - 666.1
     - 0
     - 0
   * - ``u_rst_sync``
     - 5
     - 5
     - 0.9
     - 0
     - 2,421.3
     - 2,430.8
     - 0
     - 0
   * - ``sfh_top`` (``.``)
     - 1
     - 299
     - 26.1
     - 0
     - no endpoint
     - no endpoint
     - 0
     - 0
   * - Total
     - 907,872
     - 946,632
     - 322,844.4
     - 609
     - -1,542.1
     - 0.3
     - 2,278
     - 0

After the block repair the block meets the target by 0.3 ps, with no failing endpoint and no maximum slew or capacitance violation. The output ports have 637.2 ps of slack. ``repair_design`` inserted 38,760 buffers in 68,482 nets (area +0.7 %) and left a worst slack of -45.8 ps at one endpoint, ``u_spc/u_ahead/beyond_q``. ``repair_timing`` sized up 13 cells and swapped the pins of 4 to bring that endpoint to 0.3 ps. Which of the inserted buffers lie on that path has not been checked. The area after the block repair is 2,140 um2 (0.7 %) above the stitched netlist.

The worst path of the block is the worst path of ``sfh_spc`` out of context (see `Speculation controller`_), from ``gap_first_q`` of ``u_spc/u_mirror`` to ``u_spc/u_ahead/beyond_q``. It has 2.4 ps less slack than in the unit's own run. It is the only path with less than 80 ps of slack and is expected to fail once placement adds wire delay. The suggested RTL fix is the one given there: compare the candidate sequence against the first sequence of every open gap in parallel and OR the results, in place of the chained walk through ``oldest_c``.

The ten worst paths after the block repair all lie in ``u_spc``. After the ``beyond_q`` path, the next nine run from the row register of ``u_replay/u_walk/u_chase`` (``rrow_q[3]``) to ``p1_seq_q`` of ``u_replay`` and ``crow_seq_q`` of ``u_walk``, with 80.5 to 111.1 ps of slack at 53 to 56 cells, about 10 ps less than in the unit's own run. They pass, and are the next to watch after placement.

.. list-table::
   :header-rows: 1

   * - Rank
     - Slack (ps)
     - Depth
     - Start point
     - End point
   * - 1
     - 0.3
     - 62
     - ``u_spc/u_mirror/gap_first_q[215]$_DFFE_PN0P_/QN``
     - ``u_spc/u_ahead/beyond_q$_DFF_PN0_/D``
   * - 2
     - 80.5
     - 56
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/p1_seq_q[61]$_DFF_PN0_/D``
   * - 3
     - 81.0
     - 55
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/p1_seq_q[63]$_DFF_PN0_/D``
   * - 4
     - 97.2
     - 55
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/p1_seq_q[62]$_DFF_PN0_/D``
   * - 5
     - 109.4
     - 54
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[125]$_DFFE_PN0P_/D``
   * - 6
     - 109.4
     - 54
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[189]$_DFFE_PN0P_/D``
   * - 7
     - 109.4
     - 54
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[253]$_DFFE_PN0P_/D``
   * - 8
     - 109.4
     - 54
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[61]$_DFFE_PN0P_/D``
   * - 9
     - 111.1
     - 53
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[127]$_DFFE_PN0P_/D``
   * - 10
     - 111.1
     - 53
     - ``u_spc/u_replay/u_walk/u_chase/g_macros.rrow_q[3]$_DFFE_PP_/Q``
     - ``u_spc/u_replay/u_walk/crow_seq_q[191]$_DFFE_PN0P_/D``

The worst path from each instance into each other one after the block repair is listed below, worst first. It is the worst path that passes through a net of ``sfh_top`` between the two and ends in the receiving instance.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Nets
     - Slack (ps)
     - Depth
   * - ``u_spc``
     - ``u_arb``
     - 128
     - 537.0
     - 49
   * - ``u_out``
     - output port
     - 229
     - 637.2
     - 12
   * - input port
     - ``u_out``
     - 54
     - 666.1
     - 33
   * - ``u_ing_r``
     - output port
     - 1
     - 666.4
     - 27
   * - ``u_sym``
     - ``u_spc``
     - 279
     - 695.1
     - 43
   * - ``u_arb``
     - ``u_ing_r``
     - 11
     - 703.6
     - 45
   * - ``u_arb``
     - ``u_ing_b``
     - 11
     - 750.1
     - 43
   * - ``u_arb``
     - ``u_ing_a``
     - 11
     - 775.4
     - 41
   * - ``u_out``
     - ``u_spc``
     - 29
     - 851.3
     - 46
   * - ``u_ing_a``
     - ``u_arb``
     - 303
     - 1,074.7
     - 36
   * - ``u_ing_b``
     - ``u_arb``
     - 303
     - 1,096.6
     - 36
   * - ``u_out``
     - ``u_ing_r``
     - 23
     - 1,101.4
     - 40
   * - ``u_ing_r``
     - ``u_arb``
     - 303
     - 1,149.9
     - 35
   * - ``u_out``
     - ``u_msx``
     - 1,754
     - 1,183.4
     - 34
   * - other pairs (25)
     -
     -
     - 1,201.9 or more
     -

The synchronized reset from ``u_rst_sync`` reaches all nine units and has no timed path, because recovery and removal are not checked. The worst path between units, from ``walk_low_q`` of ``u_spc/u_mirror`` to ``spc_base_q`` of ``u_arb/u_seq``, has 537.0 ps of slack at 49 cells. The path from ``u_spc`` into ``u_fv`` through ``fvi_sym`` now has 1,708.1 ps of slack at 21 cells.

Without line B
~~~~~~~~~~~~~~

``make syn-top-no_lineb`` stitches the same unit netlists, without ``u_ing_b``, under ``sfh_top`` of commit 752d4bb built with ``SFH_NO_LINEB``. As stitched, before the block repair, it holds 883,768 cells, 311,780.4 um2 and 587 macros. It fails the target by 1,542.1 ps (total negative slack -409,225.8 ps) at 2,278 endpoints, with 47,681 maximum slew and 8 capacitance violations, through the same nets between units as the ``default`` block (see `Before the block repair`_). Its block repair had not finished when this was written. Its figures after the repair will appear in ``build/syn/top/no_lineb/summary.txt``.

Before the block repair
~~~~~~~~~~~~~~~~~~~~~~~

The stitched netlist, timed before the block repair in the same run and in an earlier run of ``make syn-top-default`` without the repair step, failed the target by 1,542.1 ps (total negative slack -409,225.8 ps) at 2,278 endpoints, with 48,182 maximum slew and 8 capacitance violations. These figures are not a property of the design. They come from nets between units that neither unit run buffers. The worst was ``fvi_sym``, which leaves a flop of ``u_spc`` (``fvi_sym[1]``, a ``DFFHQx4``) and reaches 323 loads (1,601.5 fF) in ``u_fv``, with a slew of 5,710 ps and 2,674 ps of delay on that net alone. The ten worst paths then all started at ``fvi_sym[1]`` and ended in ``far_dist_s1``, ``far_sel_s1`` or ``far_hit_s1`` of ``u_fv`` (-1,542.1 to -1,427.9 ps), and the 7 failing endpoints of ``u_spc`` were at -628.8 ps or better. The slew violations included the synchronized reset, which ran unbuffered from ``u_rst_sync`` to every flop with a reset. After the block repair the worst slack of ``u_fv`` is 772.1 ps, the same as in its own run, so the buffer tree on ``fvi_sym`` closes that path without an RTL change.

Flat flow
~~~~~~~~~

No figure exists of the whole block synthesized flat by ``make syn-default``. It was started twice on the RTL of commit 56b9a1b and stopped both times inside the flow's Yosys step, long before buffering.

.. list-table::
   :header-rows: 1

   * - Run
     - Stopped after
     - Last step reached
     - Peak memory
   * - First
     - 47 minutes
     - Coarse optimization after resource sharing (step 3.14 of the flow's synthesis script)
     - 1.0 GB
   * - Second
     - 21 minutes
     - Start of coarse synthesis (step 6)
     - 1.0 GB

Other builds on the host took all of its memory during the first run (no memory available and a load average near 38 for about 25 minutes), so Yosys made almost no progress and was stopped to let the unit runs finish. The second run was stopped when synthesis and buffering could no longer finish in the time left. The peak memory is that of the canonicalization step and of the whole process tree of the synthesis step as sampled every 20 s. ``make syn-no_lineb`` and ``make syn-no_spec`` were not started.

Synthesis before buffering
--------------------------

The figures below are for the ``default`` build of an earlier RTL commit, measured with the flow and statistics steps of ``make syn-default``. That run still used the platform's ``SYNTH_MINIMUM_KEEP_SIZE`` of 1,000, which flattened the ``sfh_ing`` and ``sfh_msx`` top modules, so their own glue logic is counted under ``top``.

.. list-table::
   :header-rows: 1

   * - Instance
     - Cells
     - Area (um2)
     - Macros
   * - ``u_ing_a``
     - 31,057
     - 6,257.9
     - 8
   * - ``u_ing_b``
     - 31,046
     - 6,256.6
     - 8
   * - ``u_ing_r``
     - 30,697
     - 6,100.2
     - 8
   * - ``u_arb``
     - 39,701
     - 5,155.9
     - 0
   * - ``u_msx``
     - 89,559
     - 10,055.0
     - 0
   * - ``u_sym``
     - 39,726
     - 14,246.3
     - 12
   * - ``u_spc``
     - 337,985
     - 98,782.4
     - 83
   * - ``u_fv``
     - 90,136
     - 103,924.7
     - 332
   * - ``u_out``
     - 92,073
     - 43,968.8
     - 114
   * - ``top`` and ``u_rst_sync``
     - 1,507
     - 139.0
     - 0
   * - Total
     - 783,487
     - 294,886.7
     - 565

That run timed the netlist before any buffering and found a worst setup slack of -62,999 ps. The failing paths were dominated by unbuffered nets (one net of 835 loads in ``u_spc``, and the sweep address of ``u_out`` to 320 macros of ``u_fv``), so the figure says nothing about logic depth and is replaced by the figures after buffering once those exist.

Run time
--------

The unit runs of ``make syn-units-default`` shared the host with other builds, so their times are upper bounds. Memory is the peak of the flow's synthesis steps and of the buffering step.

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Synthesis (min)
     - Buffering and timing (min)
     - Peak memory (GB)
   * - ``sfh_ing``
     - ``default``
     - 4.4
     - 2.7
     - 0.4
   * - ``sfh_arb``
     - ``default``
     - 4.4
     - 2.5
     - 0.5
   * - ``sfh_sym``
     - ``default``
     - 3.1
     - 1.9
     - 0.5
   * - ``sfh_msx``
     - ``default``
     - 5.4
     - 6.6
     - 0.7
   * - ``sfh_fv``
     - ``default``
     - 15.8
     - 7.6
     - 0.9
   * - ``sfh_out``
     - ``default``
     - 14.2
     - 7.4
     - 1.5
   * - ``sfh_ing`` (``ing_r``)
     - ``default``
     - 26.1
     - 0.9
     - 0.5
   * - ``sfh_spc``, read-ahead
     - ``default``
     - 60.9
     - 38.4
     - 2.5
   * - ``sfh_spc``, single-cycle
     - ``default``
     - 68.5
     - not run to the end
     - 1.4
   * - ``sfh_spc``, read-ahead
     - ``no_spec``
     - 34.4
     - 8.5
     - 1.7

The flow step of the whole ``default`` build of an earlier RTL commit took 52 minutes 45 seconds. Reading and elaborating the design took 37 s, the coarse synthesis up to the memory check 7 minutes, and technology mapping started after 14 minutes. The flow's ABC mapping runs per module, one module at a time. Most modules map in seconds, ``sfh_out_regs`` took about 4 minutes, and ``sfh_spc_state`` (4,096 per-symbol state flops with three 4,096-way read ports and three per-symbol address compares) took about 20 minutes. A build therefore exceeds the 20-minute target.

Not run
=======

Floorplan, placement, routing, hold timing after clock tree synthesis and the fast corner are not part of ``make synth`` and were not run.

``make synth`` has not been run end to end, and no build of the whole block has completed flow synthesis with ``SYNTH_MINIMUM_KEEP_SIZE = 0`` (see `Flat flow`_). The whole block has been buffered and timed only as stitched from the unit netlists, in the ``default`` build (see `Whole block`_).

The single-cycle ``sfh_spc`` of commit 56b9a1b has no figure after ``repair_timing`` (see `Speculation controller`_).

``make syn-top-no_lineb`` has figures only before its block repair (see `Without line B`_), and ``make syn-top-no_spec`` has none yet. They were started one after the other once the ``default`` block had finished, because a block run takes about 23 minutes and 6.2 GB and only one may run on the host at a time. Their figures will appear in ``build/syn/top/BUILD/summary.txt``.

``make syn-units-no_lineb`` has no unit to run (see `Out-of-context units`_), so the ``default`` figures of every unit stand for it.

``make syn-units-default`` and ``make syn-units-no_spec`` complete and write ``build/syn/units/BUILD/summary.txt``. ``make syn-units`` has not been run as one target, so no summary across builds (``build/syn/units/summary.txt``) exists.
