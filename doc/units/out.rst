=====================
Output unit (sfh_out)
=====================

``sfh_out`` turns the record items of ``sfh_fv`` into the record stream, runs the hedge gate, holds the APB4 register block and the counters, and drives the reset sweep. It is built from six modules.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``sfh_out``
     - Record stage, record queue, ``out_accept``, reset sweep, counter and interrupt events.
   * - ``sfh_out_queue``
     - Queue on an ``sfh_ram_1r1w`` with a two-entry flop skid at its head. A word pushed into an empty queue goes straight to the skid.
   * - ``sfh_out_gate``
     - Decision queue, verdict outcomes, hysteresis table, stamp table, gate pipeline, band writes, hedge output.
   * - ``sfh_out_walk``
     - Pending and walk bits of every symbol in flops, the pipelined round-robin pick and the slot share.
   * - ``sfh_out_regs``
     - APB4 slave, configuration registers, table-write buffer, status and interrupts.
   * - ``sfh_out_cnt``
     - The 48 line counters and 16 block counters.

Record path
===========

The ``rec_*`` item is registered in cycle 1 (``rec_*_s1``) and pushed into the record queue in the same cycle. With the queue empty the word enters the skid and ``m_rec_tvalid`` is asserted in cycle 2, one cycle inside the budget of three. The record word is ``{kind, symbol, value, sequence}`` in the ``SFH_REC_*`` layout, and ``m_rec_tdata`` is held while ``m_rec_tready`` is low.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Record queue
     - 64 words of 128 bits in ``sfh_ram_1r1w`` plus 2 in the skid, 66 in all
   * - ``out_accept`` rule
     - High in the cycle after the sweep has ended, fewer than 32 records are held (queue plus the ``_s1`` word) and the decision queue has room
   * - Largest in-flight path
     - 33 cycles from the cycle in which ``sfh_spc`` samples ``out_accept`` high to the matching ``rec_valid``

``out_accept`` is a flop. When it is sampled low, at most 32 records are held, and every item still in flight arrives at one per cycle, so the queue needs 32 + 1 + the in-flight path, which is 66 words for a path of 33 cycles. The fair-value pipeline takes about 18 cycles and ``sfh_spc`` a few more, which leaves a margin of about ten items. The bound checker asserts that the queue never overflows.

Hedge gate
==========

Decision queue
--------------

Every record that matters to the gate enters a decision queue of 1,024 entries, in stream order, one cycle after ``rec_valid``. The gate drains it at one entry per cycle. The queue lets provisional decisions wait for their verdict without a queue after the gate.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Record
     - Operation
     - Held for the verdict
   * - hedge class 1
     - evaluate
     - if kind ``PROVISIONAL``
   * - hedge class 2
     - evaluate
     - yes
   * - hedge class 3
     - suppress
     - if kind ``PROVISIONAL``
   * - hedge class 0
     - last value
     - if kind ``PROVISIONAL``
   * - ``VERDICT``
     - verdict
     - no
   * - ``COMMIT``
     - clear the tag flags
     - no

The first four rows apply to the records that carry a fair value of their symbol (kinds 0 to 3, ``CORRECTION``, ``SYM_COMMIT`` and ``RESTORE``), and every one of them also offers its value as the last value of its symbol (see `Last value`_). Each entry carries the low 16 bits of the record's sequence number and two flags, one for a ``SPECULATIVE`` record and one for a ``RESTORE`` or ``CORRECTION`` record, so an entry is 83 bits wide. The ``SYM_COMMIT``, ``RESTORE`` and ``COMMIT`` entries also start a walk when they reach the decision stage. ``LOST`` and ``SESSION`` records do not enter the queue.

The good bit of each ``VERDICT`` record (value bit 47) is pushed into a 64-entry outcome FIFO when the record arrives. A held entry at the head of the queue waits until the outcome FIFO is not empty, and then runs as written on a good outcome or as a no-op on a bad one. The ``VERDICT`` entry itself pops the outcome. Because one cut-through frame is in flight at a time, the head outcome always belongs to the held entries at the head.

The decision queue accepts records while it holds fewer than 992 entries and the outcome FIFO fewer than 32, and both limits feed ``out_accept``. A held frame adds at most 512 messages plus the items issued during its own verdict latency, so the limit is never reached while the head waits for a verdict.

Hysteresis table
----------------

One ``sfh_ram_1r1w`` of 4,096 entries of 145 bits holds the per-symbol state. The sweep writes zeros to every entry.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - last
     - Committed fair value of the symbol, used by the walk
   * - 95:48
     - ref
     - Reference fair value
   * - 96
     - ref valid
     - A reference has been taken
   * - 128:97
     - band
     - Hysteresis band (``BAND[s]``)
   * - 144:129
     - tag
     - Low 16 bits of the sequence number of the record that wrote ``last``

The pending bit and the walk bit of each symbol are flops in ``sfh_out_walk``. The tag flag of each symbol is a flop in ``sfh_out_gate``.

Last value
----------

A symbol's records reach the gate in sequence order, except from its first ``SPECULATIVE`` record to the next ``COMMIT`` record. In that time the scan and a fill at ``C`` send ``COMMITTED`` records of older messages after the ``SPECULATIVE`` records of newer ones, and the flip makes the newest speculative value the committed one. The gate therefore keeps ``last`` in sequence order while the symbol's tag flag is set. A ``SPECULATIVE`` record sets the flag, and the ``COMMIT`` record clears the flags of all symbols when it reaches G2. At G2 a value record writes ``last`` and the tag when any of these holds.

* It is a ``RESTORE`` or ``CORRECTION`` record, which also clears the flag.
* The flag is clear.
* Its sequence tag minus the stored tag, taken as a 16-bit serial number, is not negative.

A record that does not write ``last`` leaves the entry's last value and tag as they were. While a flag is set, the symbol's records in flight lie within the window of 8,192 numbers, so the 16-bit comparison is exact. After the ``COMMIT`` record a flipped symbol receives only newer records, and a poisoned symbol receives the scan's and walk's records in sequence order, so stream order is correct again. A stale symbol receives no value record before its ``RESTORE`` record, which takes effect regardless. In the ``SFH_NO_SPEC`` build no flag is ever set. A record evaluated on arrival is the newest of its symbol, and the bound checker asserts that it always writes ``last``.

Gate pipeline
-------------

Cycles are counted from ``rec_valid`` with the decision queue empty.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Stage
     - Cycle
     - Work
   * - ``_s1``
     - 1
     - Classify the record and push it into the decision queue.
   * - G0
     - 2
     - Pick the walk item or the queue head, and read the hysteresis table.
   * - G1
     - 3
     - Take the read data, forwarded from the write of the previous operation when the symbol matches.
   * - G2
     - 4
     - Forward again from the write of the operation one ahead, compare, decide, write the table and the pending bit.
   * - G3
     - 5
     - ``m_hdg_tvalid`` for one cycle.

At G2 the comparison is made as two 50-bit subtractions, ``fv - ref - band - 1`` and ``ref - fv - band - 1``. A result that is not negative means the fair value left the band, and the first one sets the ``up`` bit. The outcome of an evaluation is as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Condition
     - Outcome
   * - ``CTRL.HEDGE_EN`` clear
     - Only the last value is written.
   * - ``gap_active`` high
     - Pending bit set, ``SUPPRESSED`` counted.
   * - no reference
     - Reference taken, pending bit cleared, no hedge.
   * - outside the band
     - Hedge, reference set to the fair value, pending bit cleared.
   * - inside the band
     - Pending bit cleared.

A suppress operation sets the pending bit and counts ``SUPPRESSED`` while ``CTRL.HEDGE_EN`` is set.

Pending walk
------------

A walk sets the walk bit of every pending symbol. It is started by a ``COMMIT``, ``SYM_COMMIT`` or ``RESTORE`` entry at G2, when ``gap_active`` has stayed low for 32 cycles, when ``spc_walks_pending`` falls, and one cycle after a decision is suppressed while ``spc_walks_pending`` and ``gap_active`` are low. The last two start a walk for symbols that become clean at the end of a scan without a record, and for suppressed decisions of the scan that reach G2 after it has ended. Walk bits are picked while ``CTRL.HEDGE_EN`` is set, the gap has been closed for 32 cycles and the sweep is over.

The 4,096 walk bits form 64 groups of 64. The pick is spread over registered steps so that no logic works on more than one group of 64 bits, or on the 64 group summaries, in one cycle. The only wide structures are the 64-way group read of the load step and the 4,096-way pending-bit and tag-flag reads of G1. Every group read, and every update of the pending and walk bits, is built group by group from a one-hot group select and a one-hot bit select, because with a vector indexed by the symbol number the logic optimization of the synthesis flow (ABC) did not finish in 17 minutes.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Step
     - Work
   * - summary
     - One register per group holds the OR of its walk bits. It is computed from the next value of the walk bits, so it is always exact.
   * - choose
     - The next group is chosen round-robin from the summaries, starting after the last chosen group, and registered. The group that waits to be loaded and the group loaded in the previous cycle are masked out.
   * - load
     - When the word register runs out, the chosen group's 64 walk bits move into it. Whether the word runs out is decided from the word register alone, with the pick of the cycle applied last. A new group is chosen in the same cycle, so a load follows the last pick of a word without a gap.
   * - clear
     - One cycle after a load, the bits of the word register, which still holds the loaded word, are cleared from the group's walk bits. Bits set by a walk in between stay, so their group is chosen again later.
   * - pick
     - The lowest bit of the word register is cleared and its symbol registered (W0).

The picked symbol then goes through the clean query.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - W0
     - Pick from the word register, as above.
   * - W1
     - ``clean_query_sym`` from the W0 flop.
   * - W2
     - ``clean_query_clean`` arrives. A clean symbol is issued at G0 ahead of the queue head and is evaluated against its last value if still pending at G2, unless a record of it is still on its way (see `Clean order`_).

A pick is made in every cycle in which the queue head cannot issue. In addition, when 15 cycles have passed without a pick, the next cycle picks whether or not the head is ready, so a walk advances by at least one symbol every 16 cycles. A clean symbol then takes one G0 slot from the queue, so pending decisions take at most one slot in 16 while the queue is busy. A symbol that is not clean takes no slot, keeps its pending bit and waits for the next walk.

A set or clear of a pending bit made at G2 is registered and lands in the pending bits one cycle later, so the decode over 4,096 bits starts from flops and not from the G2 decision. A walk started in that cycle takes the registered set or clear into account. The pending bit for G2 is read at G1 and registered, with the registered set or clear and the one made at G2 in the same cycle forwarded, so the 4,096-bit read is not in the G2 decision path.

Clean order
-----------

A picked symbol is issued from W2 only when no record of it issued by ``sfh_spc`` up to the clean query is still ahead of G0. This covers every record decided before the symbol became clean, whatever made it clean. The gate watches the items that ``sfh_spc`` issues to ``sfh_fv`` (``fvi_valid``, ``fvi_kind``, ``fvi_sym``), and an item of a kind that carries a symbol reaches the decision queue as a record exactly 19 cycles later (``ISSUE_TO_QUEUE``) unless ``sfh_fv`` drops it. The bound checker asserts that latency. In W1, while the query is made, three places are searched for the picked symbol.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Place
     - Search
   * - Item input and an 18-stage shift register of item symbols
     - Items of the last 19 cycles, compared by symbol.
   * - Record stage ``_s1``
     - The value record pushed in the W1 cycle.
   * - Stamp table, one ``sfh_ram_1r1w`` of 4,096 entries of 16 bits
     - The push count of the symbol's newest value record, written at the push. In W2 the record is still queued when the stamp minus the pop count is below the push count minus the pop count, all as 16-bit numbers. The sweep writes zeros.

A symbol found in any of them is not issued, and its walk bit is set again. Push and pop counts are 16-bit counters of the decision queue, band entries included. A stamp that was written 65,536 or more pushes ago can look queued, which only delays the symbol until the pop count has moved past it.

Pending bound
-------------

The bound of the specification follows from the pick rate and the round-robin order.

* A walk started at G2 sets the walk bits one cycle later, and the summaries show them in the same cycle.
* While a symbol's walk bit waits, its group is always eligible, so every choice moves toward that group and no group is loaded twice before it. At most 63 other groups of 64 bits and the rest of the word being picked (63 bits) come first, which is at most ``N + 64`` picks for N pending symbols.
* Each pick takes at most 16 cycles, and W1, W2 and G0 to G3 add 6 cycles.
* The entry that starts the walk can wait in the decision queue behind at most 1,024 entries, drained at 15 in 16 cycles, and behind the verdict of the frame in flight, at most a maximum frame and the pipeline (about 240 cycles).
* A symbol with a record on its way is picked again after the rest of the walk. Once the gate has opened for it, such a record is a newer record of the clean symbol, and one that evaluates the symbol clears its pending bit. Newer records that keep arriving without evaluating it could hold it back further, and that case is not counted below.

This gives at most ``16 x (N + 64) + 1,100 + 240 + 32 + 6`` cycles from the gate opening to the evaluation, within the specified ``16 x N + 4,096``. The bound checker follows one symbol at a time from the walk that marks it to its pick and asserts at most ``16 x (4,096 + 64) + 8`` cycles in which the walk may run.

Band writes
-----------

A ``BAND[s]`` write leaves the register buffer as an internal request. The gate pulses ``host_slot_req`` once, and then inserts a band entry into the decision queue in the first cycle in which no record is pushed. ``sfh_spc`` leaves one issue slot empty within 8 cycles of the pulse, and that slot reaches ``_s1`` one in-flight path later, so the insertion takes at most 1 + 8 + 33 cycles. The write takes effect at G2 in stream order, so decisions from records before the insertion point use the old band and later ones the new band. The table write completes at the insertion.

Hazards
-------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Hazard
     - Resolution
   * - Two operations on one symbol in consecutive cycles
     - The table read of the second misses the write of the first, so G1 and G2 forward from the registered last write.
   * - A pending bit set and cleared in one cycle
     - The set wins.
   * - A walk starts while a group is in the word register
     - The group's walk bits are set again and the group is chosen once more after the others, so its symbols are visited twice, which changes nothing.
   * - A new evaluation of a pending symbol
     - The evaluation clears the pending bit, since the walk would compare the same last value against the same reference.
   * - A record of a picked symbol issued up to its clean query and not yet past G0
     - The pick is not issued and its walk bit is set again (see `Clean order`_).
   * - ``gap_active`` rising in the cycle after a decision
     - The hedge decided at G2 leaves from the G3 register one cycle later. No hedge is decided while ``gap_active`` is high.

Registers
=========

The decode, the read data and ``pslverr`` are registered in the setup phase, and writes take effect in the access phase. A flop set in the first cycle after reset holds ``pready`` low until then. While it is clear, a selected transfer is decoded in every cycle whatever ``penable`` is, and nothing is written, so a transfer held across reset completes with the decode of the first cycle. ``pslverr`` is returned for an unmapped address and for a write with ``pstrb`` other than ``4'hF``, and such a write has no effect. ``LOC_CMD``, ``EXP*`` and ``BAND`` writes go into a one-entry buffer that also captures ``LOC_KEY``, ``LOC_DATA`` and ``LOC_INDEX``, so those registers can be written again while the command is pending. A table write that finds the buffer busy is held with ``pready`` low. The buffer issues nothing before ``sweep_done``, and it frees on ``loc_wr_done``, ``exp_wr_done`` or the band insertion. ``LOC_CMD`` starts a write only when bit 0 of the written value is set.

``IRQ_STATUS`` bits are set by the events below and cleared by writing 1. A set and a clear in the same cycle leave the bit set. ``irq`` is the OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bit
     - Event
   * - 0
     - block event ``GAPS`` of ``sfh_arb``
   * - 1
     - block event ``LOST`` of ``sfh_arb``
   * - 2
     - block event ``SESSIONS`` of ``sfh_arb``
   * - 3
     - block event ``LATE_FILLS`` of ``sfh_arb``
   * - 4
     - block event ``LATE_SNAPS`` of ``sfh_spc``
   * - 5
     - ``FIFO_OVF`` of any line
   * - 6
     - none (reserved, reads zero)

Counters
========

Each counter is the OR of the event pulses for its index, registered once, so a counter moves one cycle after its event. ``RECORDS``, ``CORRECTIONS`` and the stale interrupt count records as they are accepted on ``m_rec``. ``HEDGES`` counts ``m_hdg_tvalid`` and ``SUPPRESSED`` the suppressions at G2. The counters reset to zero and are read through a 64-way multiplexer.

Reset
=====

Every control flop is reset by ``rst_n``. The sweep starts with reset, drives ``sweep_active`` with ``sweep_addr`` counting from 0 to 4,095, and then keeps ``sweep_done`` high. During the sweep the hysteresis and stamp tables are written with zeros through their write ports, and ``out_accept`` is low. The queue pointers, the outcome FIFO, the pending and walk bits, the tag flags, the push and pop counts, the item shift register, the group summaries, the word register and the slot share counter are flops cleared by reset, so no RAM content is trusted after reset.
