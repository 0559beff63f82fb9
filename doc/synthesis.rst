=============================
Scheelite-FH synthesis
=============================

``sfh_top`` is synthesized for ASAP7 with the stock OpenROAD flow scripts. The netlist is then buffered and sized by the flow's resizer, as the flow would do before placement, and timed at the slow corner. Synthesis is hierarchical, so cells, area and failing paths can be assigned to the units. Layout is not part of this step.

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

``rst_n`` is asynchronous to ``clk`` and only reaches ``u_rst_sync``, so it has no timing relationship to check. The synchronized reset tree is only built at placement, so ``syn/repair.tcl`` disables recovery and removal checks and times data pins only.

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

The worst setup slack and the number of failing endpoints of every hierarchy path, the ten worst paths (one per endpoint) and the worst path of the fair-value update loop (through ``fv_prev_s17`` of ``u_fv``) are reported after each of the two steps. An endpoint belongs to the unit of its pin. A cell added by the resizer belongs to the unit of the cell that drives it, or, behind an input port or a tie cell, of the cells it drives. Logic depth is the number of cells on a path after the launching flop or port, buffers included.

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
   * - ``u_ing_*`` frame FIFO banks (2 per line)
     - 512 x 64
     - 4 x ``fakeregfile_128x64`` each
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

The default build holds 565 macros.

``syn/asap7/sim/run_ram_check.sh`` (``make syn-ram-check``) simulates both wrappers in Icarus against the generic ones for twelve sizes, covering every branch (flops, single and multiple rows and columns, folded words, a depth that is not a power of two, each register-file type). The first ``DEPTH`` cycles write every word, and 6,000 random cycles follow, with same-address reads and writes forced on a quarter of the register-file reads. The read data of every cycle must match, at least 4,000 cycles must return defined data, and the macro type and count must equal the expected ones in the script. The macro models are written by ``syn/asap7/sim/gen_macro_models.py`` from the platform's macro list, because the platform's own Verilog views have a different pin list and write by OR. The models drive X wherever the macro output is not defined. Three deliberate test bugs applied to copies of the wrappers (no output hold, wrong write-lane mask, hold select on writes) each made the check fail. ``make syn-ram-check`` passes on the RTL of commit 439b0ac.

Results
=======

After buffering
---------------

No build has been timed after buffering yet. ``make syn-default`` was started twice on the RTL of commit 439b0ac, on a host shared with other builds. The first run was stopped by the host running out of memory after 40 minutes, in technology mapping, with Yosys at 3.2 GB. The second run had reached the same step after 44 minutes when it was stopped, again before the buffering step. ``make syn-no_lineb`` was started and stopped for lack of memory, and ``make syn-no_spec`` was not started. There are therefore no figures for cells after repair, worst setup slack per unit or the ten worst paths of any build, and the difference between the ``no_spec`` and ``default`` netlists has not been measured.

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

The flow step of the default build took 52 minutes 45 seconds. Reading and elaborating the design took 37 s, the coarse synthesis up to the memory check 7 minutes, and technology mapping started after 14 minutes. The flow's ABC mapping runs per module, one module at a time. Most modules map in seconds, ``sfh_out_regs`` took about 4 minutes, and ``sfh_spc_state`` (4,096 per-symbol state flops with three 4,096-way read ports and three per-symbol address compares) took about 20 minutes. A build therefore exceeds the 20-minute target.

Not run
=======

Floorplan, placement, routing, hold timing after clock tree synthesis and the fast corner are not part of ``make synth`` and were not run.

``make synth`` has not been run end to end. No build has completed flow synthesis with ``SYNTH_MINIMUM_KEEP_SIZE = 0``, and no build has been timed after buffering.
