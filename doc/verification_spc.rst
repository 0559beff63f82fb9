=======================================
Speculation controller unit testbench
=======================================

The unit testbench ``tb_sfh_spc`` drives the real ``sfh_spc`` and the real ``sfh_fv``, connected as in ``sfh_top``, and plays every unit around them. Stimulus comes from an abstract arbiter in C (``dv/unit/spc/sfh_spc_arb.c``). It cuts the venue generator's message sequence into frames, drops chosen frames so that gaps open, and emits the items that the arbiter, splitter and locator lookup would deliver, as described in the microarchitecture document, sections "Arbiter to splitter" and "Items after the splitter". Expected values come from the C reference model's in-order reference. The testbench never reads them from the design.

Structure
=========

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Role
   * - ``sfh_spc_arb.c``
     - Venue frames decoded by the model, the abstract arbiter with its own ``expected`` and four gap entries, the scenarios, and per session the model's expected record of every sequence number.
   * - ``sfh_spc_arb_pkg.sv``
     - DPI imports of the above.
   * - ``tb_sfh_spc.sv``
     - Reset and sweep, exp table loading through the ``sfh_fv`` write port, the item driver, ``out_accept`` and host slot requests, the record checker and the end checks.
   * - ``spc.mk``
     - Rule ``unit-spc``: builds into ``build/unit_spc`` and runs the list.

Each scenario is built whole before the clock starts. Every venue frame is offered to the model, including frames the arbiter drops, so the model's strict check of lost intervals is off and each lost interval is registered with the model when the arbiter declares it.

Items sent
==========

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Situation
     - Items
   * - no real gap open, line frame
     - ``PROV`` messages (line A), then ``FRAME_END`` good and cut-through with ``expected`` after the frame.
   * - no real gap open, verified frame
     - ``LIVE`` messages (line A or R), then ``FRAME_END`` good, not cut-through.
   * - bad cut-through frame
     - ``PROV`` messages with corrupted prices and sizes (and, where the scenario asks, symbols moved to lagging candidates), ``FRAME_END`` bad with ``expected`` rolled back to the frame's first sequence number. The range is then sent again as ``PROV`` from line B or ``LIVE`` from line R.
   * - frames beyond a dropped range
     - ``GAP_SET`` real for the range, then ``POST`` frames, each with ``FRAME_END`` good.
   * - fill
     - One recovery frame over a consecutive range. Only messages in open gaps are kept, as ``FILL`` with their gap entry, then ``FRAME_END`` good with ``expected`` unchanged, then one ``GAP_SET`` per changed entry (shrunk, split into a free entry, or free). A part that would split a gap with no free entry is trimmed and sent later.
   * - lost gap
     - ``GAP_SET`` lost for the oldest open gap.
   * - session change
     - ``GAP_SET`` lost for every open gap, oldest first, then ``SESSION``, then the new session's frames.

Item flags ``FIRST`` and ``LAST`` mark the first and last item sent for a frame.

Checks
======

Records are checked as they leave ``sfh_fv``, against the interface specification, section "Records".

* A message record must name a delivered, non-no-op sequence number of the current session with the model's symbol. ``COMMITTED`` records are final and must equal the model's value.
* ``PROVISIONAL`` records become final at a good ``VERDICT`` and are checked then. A bad ``VERDICT`` voids them, and one ``CORRECTION`` must follow per symbol of the voided records, in order of first appearance, before any later provisional or marker record. Its sequence and value must be the model's last record of that symbol before the bad frame (zero when there is none).
* ``SPECULATIVE`` records become final at the next ``COMMIT`` unless a later record for the same sequence number replaces them. ``LOST`` and ``SESSION`` void the speculative records not yet committed.
* ``REPLAY`` records become final at their symbol's ``SYM_COMMIT`` and are checked then. ``SYM_COMMIT`` must carry a message of that symbol with the model's value, at or above the replayed records it completes.
* ``VERDICT`` (sequence, count, good bit), ``COMMIT`` (``expected`` at the flip), ``LOST`` (first, length) and ``SESSION`` (session, ``expected`` low bits) must arrive in the order of their markers, with symbol zero. A ``COMMIT`` after a lost last gap is accepted but not required.
* Hedge classes follow the state table: 2 for ``PROVISIONAL``, 3 for ``SPECULATIVE`` and ``REPLAY``, 1 or 3 for ``COMMITTED``, 1 for ``SYM_COMMIT``.
* No message record may follow a ``LOST`` or ``SESSION`` record, because the scenarios restore no symbol.
* Walk finish (interface specification, section "Walk finish"), in the tests that ask for it: at a good ``VERDICT`` record of frame ``F``, every symbol with ``REPLAY`` records not yet completed whose last ``REPLAY`` record is the model's last record of that symbol below the first sequence number of ``F`` must have its ``SYM_COMMIT`` record within twice the frame's kept count plus 40 cycles. These tests keep ``out_accept`` high and send no host slot requests, so every cycle counts.
* ``fvi_valid`` must be low in every cycle with ``out_accept`` low, and each host slot request must be followed by a cycle with ``fvi_valid`` low within 8 cycles.

Once the stream is quiet, every delivered sequence number must carry a final last record equal to the model (or none where the model has none), the committed records of each symbol must become final in increasing sequence order, every symbol's last final record must equal the model's final state, ``spc_commit`` must equal ``expected``, ``spc_walk_low`` must equal ``spc_commit``, the clean query must report every symbol clean (or not clean after a loss), and the ``FLIPS`` and ``WALKS`` events must match the ``COMMIT`` and ``SYM_COMMIT`` records. Each test also fails when its scenario did not reach the condition it is named after.

Tests
=====

Every test runs with ``--assert``, random initial state, a fixed seed and a cycle watchdog, and prints ``PASS spc_NAME`` or ``FAIL spc_NAME: reason``.

.. list-table::
   :header-rows: 1
   :widths: 25 8 67

   * - Test
     - Seed
     - Scenario
   * - ``cut_through``
     - 1
     - No gap. Good and bad cut-through frames and verified frames.
   * - ``gap_in_order``
     - 2
     - One gap filled in order.
   * - ``gap_reverse_partial``
     - 3
     - One gap filled by a split, a shuffled partial pass and a reverse pass.
   * - ``walk_live``
     - 4
     - Eight symbols, a gap filled in reverse, then live frames while the walks run.
   * - ``dr02_reverse_fill``
     - 5
     - Two gaps, the later one filled first, with one symbol in both post-gap intervals and in the later fill (the build fails if no such symbol exists).
   * - ``dr06_bad_append``
     - 6
     - Bad cut-through frames with messages moved to lagging symbols while walks run.
   * - ``dr08_gap_in_walk``
     - 7
     - A new gap opened while walks are pending, then filled in reverse.
   * - ``lost_gap``
     - 8
     - A partly filled gap declared lost, then live traffic of stale symbols.
   * - ``session_change``
     - 9
     - A session change with no gap open, then one with a gap open.
   * - ``random_a``, ``random_b``, ``random_c``
     - 101, 102, 103
     - Random mixes of live, bad, verified and post-gap frames, up to four gaps and partial fills in any order.
   * - ``replay_rate``
     - 11
     - 32 symbols, about 2,000 post-gap messages and a reverse fill, then ``LIVE`` items at 0.25 per cycle. Replayed records (``REPLAY``, and ``COMMITTED`` with hedge class 3) per cycle from the closing ``GAP_SET`` to the end of the walks must be at least 0.6, and the live rate at least 0.2.
   * - ``replay_chain``
     - 12
     - As ``replay_rate`` with one symbol, so the fill leaves a single chain of about 2,000 rows and every live item joins it. The same rates must be met.
   * - ``busy_finish``
     - 13
     - Two symbols, each in nearly every frame, a gap filled in reverse, then cut-through frames at 0.25 messages per cycle while the walks run. The walk-finish rule must hold and be met at least once.

Running
=======

``make unit-spc`` runs the list and ends with ``N passed, N failed``. It exits non-zero for a failure whose test is not listed in ``dv/tests/known_failures.txt``. ``+show=N`` prints the first ``N`` failures instead of stopping at the first, and ``+trace`` prints every item and record.

Readings taken
==============

The specification leaves these points open. The testbench takes the reading given.

* A ``GAP_SET`` lost closes its entry, and no ``GAP_SET`` free follows it.
* The arbiter only declares the oldest open gap lost, because the model makes symbols stale at the lost interval while ``sfh_spc`` makes them stale at the marker.
* A ``GAP_SET`` free carries the entry's old first sequence number and count zero.
* ``out_accept`` applies in the cycle it is sampled.
* The symbol field of ``VERDICT``, ``COMMIT``, ``LOST`` and ``SESSION`` records is zero.
* "Per symbol, the committed records are in increasing sequence order" is read in the order in which records become final.

Not covered
===========

Snapshots (``SNAP`` items and ``RESTORE`` records), ``cfg_init_stale``, the window limit, and hedge decisions (``sfh_out``) are not exercised here.
