=================================
Scheelite-FH synthesis and layout
=================================

``sfh_top`` is built for ASAP7 with the stock OpenROAD flow scripts, one unit at a time. Each of the seven units is synthesized, buffered and sized as a design of its own, and the block is then stitched from the buffered unit netlists, buffered and sized as a whole and timed at the slow corner. Layout runs the stock flow on each unit, from synthesis to detailed routing where the host can route it, and to placement for the larger units. The whole block synthesized flat in one Yosys run did not finish in two attempts, so the stitched block is the synthesis of record.

Running
=======

``FLOW_HOME`` must point to the flow scripts. Every target below runs outside CI, in ``build/``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Contents
   * - ``make synth``
     - ``syn-ram-check``, then ``syn-top-default``, ``syn-top-no_lineb`` and ``syn-top-no_spec`` one after another
   * - ``make syn-top-BUILD``
     - The stitched block of one build (see `Stitched block`_), after the unit runs it needs
   * - ``make syn-units-BUILD``, ``make syn-units``
     - Synthesis, buffering and timing of every unit that the build changes (see `Units`_), or of all builds
   * - ``make syn-units-tagged``
     - ``sfh_spc`` of another copy of the RTL, given by ``SYN_UNIT_SOURCE`` (the folder holding its ``rtl/``) and named by ``SYN_UNIT_TAG``, in the ``default`` and ``no_spec`` builds
   * - ``make pnr-UNIT``
     - Layout of one unit in the stock flow (see `Layout`_), in ``build/pnr/BUILD/UNIT``. ``PNR_BUILD`` selects the build (``default`` unless given) and ``PNR_SOURCE`` another copy of the RTL.
   * - ``make pnr``
     - ``pnr-UNIT`` for every unit, then the release check over all of them
   * - ``make syn-ram-check``
     - Comparison of the ASAP7 RAM wrappers with the generic ones (see `Memory mapping`_)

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

A missing tool, a failing flow step, an error in an OpenROAD log, a missing report or an unparsed report line stops every target with an error. The flow's own make is called with ``-j1``, because its netlist and SDC are two targets of one recipe and a parallel make would start Yosys twice on the same files.

Flow settings
=============

``syn/config.mk`` is the one flow configuration for synthesis and layout. ``SFH_BUILD`` selects the build, ``SFH_UNIT`` one unit as the design (``sfh_top`` when empty), and ``SFH_SOURCE`` another copy of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Reason
   * - ``SYNTH_HDL_FRONTEND = slang``, ``--unroll-limit 100000``
     - Some units loop over the 4,096 symbol flops
   * - ``--no-implicit-memories``
     - Only the RAM wrappers hold memories. Every other array (pipeline arrays, FIFOs up to 2,752 bits, the sym stash) becomes flops, so the flow's 4,096-bit memory limit (``SYNTH_MEMORY_MAX_BITS``, left at its default) is not reached by an array that was never meant to be a RAM.
   * - ``syn/canonicalize.tcl``
     - ``memory_map -rom-only`` turns case tables into logic. The reciprocal seed table (1,024 x 15 bits) would otherwise be inferred as a 15,360-bit ROM and refused by the memory limit.
   * - ``SYNTH_HIERARCHICAL = 1``, ``SYNTH_MINIMUM_KEEP_SIZE = 0``
     - Every module keeps its hierarchy, so figures per module need no estimate
   * - ``SYNTH_ARGS = -noabc``, empty ``ADDER_MAP_FILE``
     - The flow's own ABC pass maps the logic
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - Every fakeram and fakeregfile macro of the platform
   * - ``CORNER = WC``, ``CORNERS = WC BC``, ``WC_LIB_FILES``, ``BC_LIB_FILES``
     - Synthesis and repair use the slow corner. Layout reports setup at the slow and hold at the fast corner, with the macro libraries in both.
   * - ``MACRO_PLACE_HALO = 2 2``, ``GDS_ALLOW_EMPTY = fake.*``
     - Settings for the fake memory macros
   * - ``CORE_UTILIZATION = 40``
     - Die size of a unit's layout
   * - ``PRE_FLOORPLAN_TCL``, ``PRE_MACRO_PLACE_TCL``
     - ``syn/data_pins.tcl`` turns off recovery and removal checks (see `Constraints`_)
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr.tcl`` writes the layout figures after the flow's final report (see `Layout`_)

Constraints
===========

``syn/constraint.sdc`` holds one clock and the port budgets. It applies to the block and, unchanged, to every unit as a design of its own.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - ``clk``
     - 2,560 ps (390.625 MHz)
   * - Input delay on every input but ``clk``, ``rst_n`` included
     - maximum 768 ps (30 % of the period), minimum 0 ps
   * - Output delay on every output
     - maximum 768 ps, minimum 0 ps
   * - ``rst_n`` of ``sfh_top``
     - False path
   * - ``rst_n`` of a unit
     - Timed to the recovery and removal checks of its flops, with the input delay of a data input

``rst_n`` of the block is asynchronous to ``clk`` and only reaches the reset synchronizer ``u_rst_sync``, so it is not timed. Every unit receives the synchronized reset, so a unit's ``rst_n`` is timed from its input delay to the recovery and removal checks of its flops. The reset nets are unbuffered until ``repair_design`` has run, so ``syn/data_pins.tcl`` turns those checks off before it. This applies to the floorplan and macro placement steps of the flow, and to ``syn/repair.tcl`` and ``syn/top.tcl`` up to their ``repair_design``. Both scripts turn the checks on again right after it, so the ``repair_timing`` that follows and every setup figure reported after ``repair_design`` include recovery, and ``syn/top.tcl`` reports removal as well.

The port budgets apply at every unit boundary. A path from a unit input to a flop has 1,792 ps less the setup time, a path from a flop to a unit output 1,792 ps, and a path from an input straight to an output 1,024 ps. These setup budgets are not derived from the driving or receiving unit, so a path that crosses two units is checked in full only in the stitched block. Configuration inputs, which come from registers of ``u_out``, get the same budget.

The hold budgets compose. A unit output must not change before the clock edge (minimum 0 ps), and a unit input is timed as if it changed at the edge (minimum 0 ps), so with one ideal clock a net between two units meets hold in the stitched block when the driving unit meets its output minimum and the receiving unit its input minimum. With a clock tree, the difference between the insertion delays of two units is not budgeted, so hold between units is met by construction only with the ideal clock.

Units
=====

``make syn-units-BUILD`` runs each unit that the build changes as a design of its own, in ``build/syn/units/BUILD/UNIT``.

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

A unit takes its own file list and ``rtl/common/common.f``, with the RAM mappings, flow settings and SDC of the block. ``sfh_ing`` is built with its default ``LINE`` of 0, the logic of ``u_ing_a`` and ``u_ing_b``. ``u_ing_r`` has a ``LINE`` of 2, which adds the recovery checks and halves the frame FIFO, so it is built as the unit ``ing_r`` from the same RTL with the flow's ``VERILOG_TOP_PARAMS`` set to ``LINE 2``. Only ``sfh_spc`` contains ``SFH_NO_SPEC``. ``SFH_NO_LINEB`` appears only in ``rtl/top/sfh_top.v``, where it removes ``u_ing_b`` and ties the line B inputs of ``u_arb`` to zero, so the ``no_lineb`` build has no units of its own and takes those of ``default``. Yosys runs under a lock (``build/syn/units/yosys.lock``), so unit runs never hold more than one Yosys between them.

After the flow's synthesis step, ``syn/repair.tcl`` reads ``1_synth.odb`` through the flow's ``run`` target and applies the resizer as the flow would before placement.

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

After synthesis and after each step it reports the worst and total negative setup slack, the failing endpoints and the ten worst paths (one per endpoint), with recovery included from ``repair_design`` on, and for ``sfh_fv`` the worst path of the fair-value update loop (through ``fv_prev_s17``). Logic depth is the number of cells on a path after the launching flop or port, buffers included. It writes the unit's netlist after ``repair_timing`` to ``buffered.v``. ``syn/summarize.py`` writes ``summary.txt`` beside each unit and a table per build. It stops with an error on a missing report or line or an unparsed line, and when the cells or area that OpenROAD reads differ from the Yosys statistics of the netlist.

Nothing is placed at this point, so nets carry pin capacitance only (ASAP7 has no wire-load model) and the clock is ideal. The slacks are optimistic by the wire delay of each net.

Stitched block
==============

``make syn-top-BUILD`` builds ``sfh_top`` from the buffered unit netlists in ``build/syn/top/BUILD``. A build takes the units listed for it in `Units`_ from its own folder and every other unit from ``build/syn/units/default``. The ``no_lineb`` block has no ``u_ing_b``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Contents
   * - ``sfh_top``
     - The flow's Yosys step with ``SYNTH_BLACKBOXES`` set to the seven unit modules, so only ``u_rst_sync``, tie cells and wiring are mapped
   * - ``syn/stitch.py``
     - Points each unit instance at its buffered netlist and drops the instance parameters, which OpenSTA does not read. The netlist of ``u_ing_r`` is renamed ``sfh_ing_ing_r`` because ``u_ing_a`` and ``u_ing_b`` already use ``sfh_ing``.
   * - ``syn/top.tcl``
     - Links ``sfh_top`` flat, times it, runs ``repair_design -pre_placement`` and ``repair_timing -setup`` on the whole block with the options of ``syn/repair.tcl`` and times it again at both corners
   * - ``syn/summarize.py --top``
     - ``build/syn/top/BUILD/summary.txt``

Each unit was buffered with open ports, so a net between units that reaches many loads, among them the synchronized reset, is buffered only by the block repair. ``eliminate_dead_logic`` is not run on the block. ``syn/top.tcl`` reports the cells, area, macros, worst setup slack and failing endpoints of each top-level instance, as stitched and after the block repair. An endpoint belongs to the instance of its pin, and an output port to ``port``. After the repair it also reports the ten worst paths, and the worst slack, total negative slack and failing endpoints of four checks with their ten worst paths: setup and recovery at the slow corner (``WC``), hold and removal at the fast corner (``BC``). Setup and hold of the data pins are also reported as stitched, before the block repair, so that the hold figure is known early in a long run. The block repair does not repair hold. For every pair of instances joined by a net of ``sfh_top`` it reports the worst setup path at ``WC`` and the worst hold path at ``BC`` through one of those nets that ends in the receiving instance.

The block has no clock tree, so every figure of the stitched block, hold and removal included, is taken with the ideal clock, which reaches every flop and macro at the same time. Hold with a propagated clock tree is reported only where a unit is laid out (``make pnr-UNIT``), and then only inside that unit. ``syn/summarize.py --top`` also stops with an error when an instance as stitched does not hold exactly the cells of its unit run.

Layout
======

``make pnr-UNIT`` runs the stock flow on one unit with ``syn/config.mk`` and ``syn/constraint.sdc``, with ``NUM_CORES`` set from ``PNR_CORES`` (2 unless given). The units ``ing``, ``ing_r``, ``arb``, ``sym`` and ``msx`` run to the flow's ``finish`` target, which includes clock tree synthesis, hold repair, global and detailed routing and extraction with OpenRCX. ``spc``, ``fv`` and ``out`` run to the flow's ``place`` target, after which ``syn/pnr.tcl`` reads ``3_place.odb`` and times it with placement parasitics and an ideal clock.

``syn/pnr.tcl`` writes ``sfh_route.txt`` or ``sfh_place.txt`` to the flow's report folder. It gives the worst and total negative slack and the failing endpoints of setup and hold at both corners, the ten worst setup paths at the slow corner and the ten worst hold paths at the fast corner, the cells, macros, area and utilization (fill and tap cells left out), and after routing the signal nets with two or more pins and no wire. ``syn/pnr.py`` reads that report, the flow's step logs and, after routing, the detailed router's violation report (``5_route_drc.rpt``), and writes ``summary.txt``. It stops with an error on a missing report or an unparsed line.

A routed unit passes when every net is routed, the router reports no DRC violation and neither the setup slack at the slow corner nor the hold slack at the fast corner is negative. ``make pnr-UNIT`` fails for a routed unit that does not pass. A unit that stops at placement is reported without failing its own target, and ``make pnr`` fails while any unit is unrouted.

Tool notes give about 30,000 cells routed in an hour and 18 GB for 60,000 cells on ASAP7, on a host of 8 cores and 23 GB shared with other builds. That decides which units are routed.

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
     - 4,096 x 145
     - 96 x ``fakeregfile_128x64``
   * - ``u_out`` stamp table
     - 4,096 x 16
     - 8 x ``fakeregfile_128x64``, four words per row
   * - ``u_out`` decision queue
     - 1,024 x 83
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

The ``default`` block stitched from the units of this RTL holds 617 macros after the block repair (see `Results`_), 8 of them in the stamp table of ``u_out``.

``syn/asap7/sim/run_ram_check.sh`` (``make syn-ram-check``) simulates both wrappers in Icarus against the generic ones for twelve sizes, covering every branch (flops, single and multiple rows and columns, folded words, a depth that is not a power of two, each register-file type). The first ``DEPTH`` cycles write every word, and 6,000 random cycles follow, with same-address reads and writes forced on a quarter of the register-file reads. The read data of every cycle must match, at least 4,000 cycles must return defined data, and the macro type and count must equal the expected ones in the script. The macro models are written by ``syn/asap7/sim/gen_macro_models.py`` from the platform's macro list, because the platform's own Verilog views have a different pin list and write by OR. The models drive X wherever the macro output is not defined. Three deliberate test bugs applied to copies of the wrappers (no output hold, wrong write-lane mask, hold select on writes) each made the check fail. ``make syn-ram-check`` passes on the RTL of commit 439b0ac.

Results
=======

The target for a release is every net routed, no violation from the detailed router, and no negative setup slack at the slow corner (``WC``) or hold slack at the fast corner (``BC``), with the 2,560 ps clock and the port budgets above. Figures without placement carry no wire delay, and a hold figure without placement is taken with the ideal clock. The unit rows and the stitched blocks were made with the present constraints, so their slack includes recovery from ``repair_design`` on. ``sfh_arb`` was synthesized from this RTL by ``make build/syn/units/default/arb/summary.txt``, and the ``default`` ``sfh_spc`` by the same rule (``build/syn/units/default/spc/summary.txt``) within a run of ``make syn-top-default``. The same run of ``make syn-top-default`` stitched the ``default`` block from these unit runs. The stitched ``no_lineb`` and ``no_spec`` blocks and the ``no_spec`` ``sfh_spc`` were made on the RTL before the last two changes of ``sfh_arb`` and ``sfh_spc`` and were not run again. The other units of the ``default`` build were synthesized again from this RTL in the same run of ``make syn-top-default`` and gave the same figures as the runs before it. ``sfh_spc`` of the ``no_spec`` build comes from the rules of ``make syn-units-tagged`` on commit a4e87bb, whose files of that unit are the same. The stitched ``no_lineb`` block was made on the RTL of commit f7d8517 with the earlier constraints (input minimum 128 ps, recovery and removal not checked). ``sfh_ing`` was laid out on the RTL of commit f7d8517, ``sfh_arb`` on that of commit 71957f7, before its snapshot hold, both with an input minimum delay of 128 ps, which the present constraints lower to 0 ps. Setup and hold figures before detailed routing are the worst over both corners, from the flow's own metrics.

.. list-table::
   :header-rows: 1

   * - Design
     - Build
     - Step reached
     - Setup slack WC (ps)
     - Hold slack BC (ps)
     - Area (um2)
     - Cells
     - Macros
     - Make target
   * - ``sfh_ing``
     - ``default``
     - Detailed routing, stopped in its first optimization iteration (7,459 violations after the first pass)
     - 106.8 after global routing
     - 16.9 after global routing
     - 9,003.3
     - 26,352
     - 22
     - ``pnr-ing``
   * - ``sfh_ing`` (``LINE`` 2, ``ing_r``)
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-ing_r``
   * - ``sfh_arb``
     - ``default``
     - Detailed routing of an earlier RTL (before the snapshot hold), 14,820 violations after the first pass; not run again
     - 15.9 after clock tree
     - 0.0 after clock tree
     - 6,201.2
     - 51,872
     - 0
     - ``pnr-arb``
   * - ``sfh_sym``
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-sym``
   * - ``sfh_msx``
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-msx``
   * - ``sfh_spc``
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-spc``
   * - ``sfh_fv``
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-fv``
   * - ``sfh_out``
     - ``default``
     - not run
     -
     -
     -
     -
     -
     - ``pnr-out``
   * - ``sfh_ing``
     - ``default``
     - Buffered
     - 580.5
     -
     - 8,924.2
     - 24,104
     - 22
     - ``syn-units-default``
   * - ``sfh_ing`` (``ing_r``)
     - ``default``
     - Buffered
     - 356.3
     -
     - 6,869.7
     - 36,389
     - 8
     - ``syn-units-default``
   * - ``sfh_arb``
     - ``default``
     - Buffered
     - 341.1
     -
     - 21,882.0
     - 183,189
     - 0
     - ``syn-units-default``
   * - ``sfh_sym``
     - ``default``
     - Buffered
     - 880.6
     -
     - 15,069.5
     - 46,495
     - 12
     - ``syn-units-default``
   * - ``sfh_msx``
     - ``default``
     - Buffered
     - 602.3
     -
     - 10,700.8
     - 94,564
     - 0
     - ``syn-units-default``
   * - ``sfh_spc``
     - ``default``
     - Buffered
     - 218.5
     -
     - 113,074.3
     - 428,789
     - 99
     - ``syn-units-default``
   * - ``sfh_spc``
     - ``no_spec``
     - Buffered
     - 214.9
     -
     - 78,616.3
     - 284,231
     - 33
     - ``syn-units-no_spec``
   * - ``sfh_fv``
     - ``default``
     - Buffered
     - 870.9
     -
     - 107,717.0
     - 117,124
     - 332
     - ``syn-units-default``
   * - ``sfh_out``
     - ``default``
     - Buffered
     - 554.4
     -
     - 52,667.2
     - 142,023
     - 122
     - ``syn-units-default``
   * - ``sfh_top`` stitched
     - ``default``
     - Stitched, before the block repair
     - -1,577.2
     - -10.0
     - 345,829.8
     - 1,096,787
     - 617
     - ``syn-top-default``
   * - ``sfh_top`` stitched
     - ``default``
     - Buffered as a whole
     - 267.8
     - -10.0
     - 348,241.6
     - 1,140,778
     - 617
     - ``syn-top-default``
   * - ``sfh_top`` stitched
     - ``no_lineb``
     - Stitched, before the block repair
     - -1,577.2
     - -10.0
     - 336,931.8
     - 1,071,521
     - 595
     - ``syn-top-no_lineb``
   * - ``sfh_top`` stitched
     - ``no_lineb``
     - Buffered as a whole
     - 387.2
     - -10.0
     - 339,279.0
     - 1,114,422
     - 595
     - ``syn-top-no_lineb``
   * - ``sfh_top`` stitched
     - ``no_spec``
     - Stitched, before the block repair
     - -1,577.2
     - -10.0
     - 311,342.5
     - 950,327
     - 551
     - ``syn-top-no_spec``
   * - ``sfh_top`` stitched
     - ``no_spec``
     - Buffered as a whole
     - 387.2
     - -10.0
     - 313,817.2
     - 991,324
     - 551
     - ``syn-top-no_spec``

Layout runs
-----------

``make pnr-ing`` was run a second time on a host that was also building testbenches and synthesizing the stitched blocks, at a load average of 20 to 40. Synthesis, floorplan, placement, clock tree and global routing took about 70 minutes and gave the same figures as the first run. The first pass of detailed routing took about 85 minutes and left 7,459 violations, and the run was stopped in the first optimization iteration. In the first attempt, on a less loaded host, it had reached 787 violations in its second optimization iteration. So detailed routing of ``sfh_ing`` has not finished in two attempts, and no unit has a routed result.

After global routing ``sfh_ing`` has 106.8 ps of setup and 16.9 ps of hold slack, 41.8 % utilization and 1,196 hold buffers. Its worst setup path runs from ``u_hdr/rx_m1_q[8]`` to ``u_desc/free_words[10]`` (31 cells). With wires, the worst slack drops from 580.5 ps without placement to 46.1 ps after detailed placement, on paths from the configuration input ``cfg_hdr_len`` to the frame FIFO macros, and those paths recover once the clock tree and its repair are in. ``sfh_arb`` of the earlier RTL kept 15.9 ps after clock tree synthesis on a flop-to-output path with 1,792 ps of budget. The hold repair buffers ``rst_n`` for the removal checks, because its minimum input delay, then 128 ps, arrives ahead of the propagated clock.

Synthesis
---------

Every unit meets the target after buffering and sizing without wires. The worst path of most units starts at an input port, where the 768 ps input budget applies, and several of those inputs are configuration registers of ``u_out``.

``u_walk`` of ``sfh_spc`` keeps the increment of the upper sequence bits of the returning link in a register of its own (``lk_high_up_q``), next to the bits themselves, so the link store's higher-slot bit only selects between two registers and the arriving sequence number joins ``walk_seq`` through the last multiplexer. Synthesis had folded that choice into a 51-bit adder with the bit as its carry input, which put the carry chain between the chase row register and ``p1_seq_q`` of ``u_replay`` (9.2 ps at 59 cells on the RTL of commit 11e4654). The read-ahead stage registers the offsets of both replay candidates and chooses after the flops, because synthesis had moved the choice, which follows ``out_accept``, ahead of the subtracts. The sample of ``CTRL.INIT_STALE`` is formed from ``in_valid`` and ``run_q`` rather than from the load, which also follows ``out_accept``. With these changes the unit meets 2,560 ps by 351.0 ps at 42 cells, on paths from the input ``out_accept`` to the version bits of ``u_state``, and by 214.9 ps in ``no_spec``.

The arbiter registers in its pick stage, for every gap entry, whether the entry's first and end offsets reach the frame's message count and whether the entry overlaps the frame, and it forms the decision for both possible parts of a frame at once (arbiter chapter, Timing). The waits of a frame over the window limit add three flops fed by a 64-bit equality and the walk bound compare, which the pick stage registers again. The worst path now runs from the gap states through the held entry's end and the compare that closes a held gap to ``decide`` and the search state of the delivered map (341.1 ps at 56 cells). The end-of-B-wait compare with the window limit reads its own copy of the held end and is off that path. The path from the registered part bounds of the search to the first stage of the delivered map has 399.1 ps.

The flow's ABC step did not finish ``sfh_out_walk`` of the RTL of commit 11e4654. An earlier unit run was stopped after ABC had run for about 17 minutes on it, and the walk synthesized as a design of its own was stopped after 10 minutes of ABC at full use of one core. That walk indexed its 4,096 pending and walk bits by symbol number to set and clear a pending bit, to clear a loaded group, to load a group and to read the pending bit of a retried symbol. Commit 8897c20 decodes each symbol into a group and a bit and builds every vector group by group with constant indices, and the walk behaves as before. With it, ``make syn-units-default`` took 16.0 minutes for the flow's synthesis of ``sfh_out`` on a loaded host and 4.2 minutes for buffering and timing. The unit's worst path runs from ``paddr`` to the read data register of ``u_regs``, 35 cells with 554.4 ps.

With the present constraints, on this RTL, the ``default`` block as stitched fails setup by 1,577.2 ps at 2,286 endpoints, again through nets between units that no unit run buffers (worst into ``u_fv``). It fails hold at the fast corner by 10.0 ps at 8 endpoints (total -74.2 ps). Every one of them is reached from a block input port with at most one cell between: ``s_a_tuser``, ``s_a_tlast`` and the same inputs of line B and the recovery stream into the first stage of their ingress, and ``m_gap_tready`` into ``m_gap_tvalid`` of ``u_arb`` (-4.4 ps). The input minimum of 0 ps leaves nothing to cover the 10 ps hold time of those flops. Every other endpoint has at least 1.9 ps. The block repair does not repair hold, and in a unit layout the flow's hold repair adds the delay.

After the block repair (22.2 minutes for loading, repair and timing at a peak of 7.3 GB), the same block meets setup by 267.8 ps with no failing endpoint and no slew or capacitance violation (1,140,778 cells, 348,241.6 um2, 617 macros). Its worst path is the worst path of ``u_arb``, and the worst path between two units has 542.8 ps (``u_arb`` into the frame FIFO of ``u_ing_r``). Hold is unchanged at -10.0 ps on the same eight port endpoints, because the repair does not touch hold. The worst hold path between two units has 30.8 ps (``u_fv/rec_valid`` to ``u_out/rec_valid_s1``). Recovery at the slow corner has 2,275.1 ps and removal at the fast corner 94.0 ps. The synchronized reset reaches the last asynchronously reset flop 292.2 ps after the clock at the slow corner and the first 110.9 ps after it at the fast corner. A unit's ``rst_n`` keeps the data budget of 768 ps maximum and 0 ps minimum, which encloses both figures, so the recovery and removal checks of a unit run are never less strict than the block's.

The stitched ``no_lineb`` block of the earlier RTL, without ``u_ing_b``, fails setup as stitched by 1,577.2 ps at 2,286 endpoints, like the ``default`` block. After the block repair (17.8 minutes for loading, repair and timing at a peak of 7.1 GB) it meets setup by 387.2 ps with no failing endpoint and no slew or capacitance violation (1,114,422 cells, 339,279.0 um2, 595 macros), on the worst path of ``u_arb``. The worst path between two units has 530.4 ps (``u_arb`` into the frame FIFO of ``u_ing_r``). Hold fails at 6 endpoints, by 10.0 ps at the five port inputs of line A and the recovery stream and by 4.4 ps at ``m_gap_tready`` (total -54.2 ps), recovery has 2,272.6 ps and removal 94.9 ps. On the RTL of commit f7d8517 with the earlier constraints the same block had met setup by 16.3 ps.

The stitched ``no_spec`` block of the earlier RTL, whose ``u_spc`` is the unit of the ``SFH_NO_SPEC`` build, fails setup as stitched by the same 1,577.2 ps at 2,286 endpoints. After the block repair (12.0 minutes at a peak of 6.4 GB) it meets setup by 387.2 ps with no failing endpoint and no slew or capacitance violation (991,324 cells, 313,817.2 um2, 551 macros), again on the worst path of ``u_arb``, with 530.4 ps between two units and 573.4 ps inside ``u_spc``. Hold fails by 10.0 ps at the same 8 port endpoints as in the ``default`` block (total -74.2 ps), recovery has 2,286.3 ps and removal 87.8 ps.

The flat synthesis of the whole ``default`` block was started twice on an earlier RTL and stopped both times inside the flow's Yosys step, after 47 and 21 minutes. The flow's ABC mapping runs one module at a time, and ``sfh_spc_state`` alone took about 20 minutes in an earlier run. ``make synth`` therefore runs the stitched block.

Not run
=======

* ``make pnr-ing_r``, ``make pnr-sym`` and ``make pnr-msx`` were not run, because ``make pnr-ing`` held the host's layout capacity for the whole session. ``sfh_msx`` has about 93,000 cells after buffering, so by the tool notes its routing needs more memory than the host has.
* ``make pnr-spc``, ``make pnr-fv`` and ``make pnr-out`` (placement and timing with placement parasitics) were not run.
* ``make synth`` and ``make pnr`` have not been run end to end.
* Placement and routing of the stitched block were not run, so the block has no hold figure with a clock tree. The block has about 970,000 cells, far beyond what this host routes.
