=============================
Scheelite-FH microarchitecture
=============================

The block is a pipeline of seven units on one clock. Frames enter three ingress instances, the arbiter moves one frame at a time onto a 128-bit message path, and every unit after the arbiter processes one ordered stream of items. An item is a message or an in-band marker, and each unit applies a marker at the point it passes.

.. code-block:: text

    line A ──► sfh_ing (A) ─┐
    line B ──► sfh_ing (B) ─┼─► sfh_arb ─► sfh_msx ─► sfh_sym ─► sfh_spc ─► sfh_fv ─► sfh_out ──► records
    recovery ► sfh_ing (R) ─┘      │                                │                     │ ├──► hedges
                                   └──► gap requests                 └─ replay buffer     └─◄► APB4

``sfh_top`` only instantiates the units, the reset synchronizer and nothing else. Every RAM sits behind ``sfh_ram_sp`` (single port) or ``sfh_ram_1r1w`` (one read and one write port). Both have a read latency of one cycle, no reset of their contents, and a read of an address written in the same cycle returns the old data.

Shared definitions are in ``rtl/include/sfh_params.vh`` (widths, fields and codes) and ``rtl/include/sfh_regs.vh`` (register map). Both are included inside module bodies.

Latency budget
==============

Latency is counted from the first beat on the winning line to the record of the frame's first message, with no gap open. With an 802.1Q tag and a 20-byte sequenced header, a 32-byte first message ends on beat 12.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cycles
   * - ingress, last needed beat to FIFO read data
     - 3
   * - arbiter select and classify
     - 2
   * - splitter and field extraction
     - 4
   * - locator lookup
     - 3
   * - speculation controller
     - 2
   * - fair-value pipeline
     - 18
   * - record formatting and output FIFO
     - 3

Common signals
==============

Every unit has ``clk`` and ``rst_n`` (asynchronous, active low, already synchronized). The reset sweep is run by ``sfh_out``, which drives ``sweep_active`` for 4,096 cycles after reset with ``sweep_addr`` (12 bits) counting from 0. Each unit clears its own RAMs at ``sweep_addr`` (and its higher addresses where a RAM is deeper, in the same cycles). ``sweep_done`` rises when the sweep ends and stays high.

Counter events are single-cycle pulses. ``*_line_evt`` vectors are indexed ``line * 16 + c`` for line counter ``c`` and ``*_block_evt`` by block counter index. Each counter is pulsed by exactly one unit:

.. list-table::
   :header-rows: 1

   * - Unit
     - Counters
   * - ``sfh_ing``
     - ``FRAMES``, ``BAD_FCS``, ``IP_HDR``, ``IP_CSUM``, ``UDP_LEN``, ``GROUP_MISS``, ``TRUNC``, ``OVERRUN``, ``COUNT``, ``FIFO_OVF`` of its own line
   * - ``sfh_arb``
     - line ``DUPLICATE``, ``RETIRED``, ``DROPPED``; block ``GAPS``, ``REQUESTS``, ``RETRIES``, ``LOST``, ``LATE_FILLS``, ``WINDOW``, ``NO_ENTRY``, ``SESSIONS``
   * - ``sfh_msx``
     - line ``UNKNOWN_TYPE``, ``MESSAGES``
   * - ``sfh_sym``
     - line ``UNKNOWN_LOC``
   * - ``sfh_spc``
     - block ``LATE_SNAPS``, ``REPLAYED``, ``FLIPS``, ``WALKS``
   * - ``sfh_out``
     - block ``RECORDS``, ``HEDGES``, ``SUPPRESSED``, ``CORRECTIONS``

``sfh_msx`` and ``sfh_sym`` count the messages of a cut-through frame (items of class ``PROV``) only after its ``FRAME_END`` marker shows a good verdict, and pulse the owed counts in cycles in which the line has nothing else to count. A bad cut-through frame adds nothing to ``MESSAGES``, ``UNKNOWN_TYPE`` or ``UNKNOWN_LOC``.

Configuration registers live in ``sfh_out`` (``sfh_out_regs``) and reach the units as flop outputs named ``cfg_*``.

Ingress to arbiter
==================

Each ``sfh_ing`` writes the message area of an accepted frame (the UDP payload after the sequenced header) into its frame FIFO, starting at byte 0 of a fresh 16-byte word, and pushes a descriptor as soon as the sequenced header is parsed. The descriptor FIFO holds 16 frames. The head descriptor and its end status are visible to the arbiter.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``hd_valid``
     - ing to arb
     - 1
     - A head descriptor exists.
   * - ``hd_snapshot``
     - ing to arb
     - 1
     - Snapshot frame (recovery only).
   * - ``hd_session``
     - ing to arb
     - 64
     - Session.
   * - ``hd_first``
     - ing to arb
     - 64
     - First sequence number, or ``N`` of a snapshot.
   * - ``hd_count``
     - ing to arb
     - 16
     - Message count from the header.
   * - ``hd_bytes``
     - ing to arb
     - 11
     - Message area length in bytes.
   * - ``hd_start``
     - ing to arb
     - 9
     - FIFO word address of the first message-area word.
   * - ``hd_avail``
     - ing to arb
     - 7
     - Words of the head frame written so far.
   * - ``hd_done``
     - ing to arb
     - 1
     - End status of the head frame is known.
   * - ``hd_good``
     - ing to arb
     - 1
     - End status is good (valid with ``hd_done``).
   * - ``hd_pop``
     - arb to ing
     - 1
     - Release the head frame and its words. Legal only with ``hd_valid``. May be given before ``hd_done``, in which case the ingress discards the rest of the frame.
   * - ``rd_en``, ``rd_addr``
     - arb to ing
     - 1, 9
     - Frame FIFO read.
   * - ``rd_data``
     - ing to arb
     - 128
     - Read data, one cycle after ``rd_en``.

The end status of a frame is visible three cycles after its last beat, one cycle after its last word is counted in ``hd_avail``. Each frame FIFO is two 512 x 64 banks, with even 8-byte groups in the low bank and odd groups in the high bank, because the beat that ends a frame can complete groups of two different words.

A heartbeat (count zero) and a frame whose message area is empty still produce a descriptor. ``hd_first`` of an empty frame is its header sequence number.

Arbiter to splitter
===================

The arbiter sends frame words and markers on one stream with ``frm_valid`` and ``frm_ready``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``frm_valid``, ``frm_ready``
     - 1, 1
     - Handshake.
   * - ``frm_marker``
     - 1
     - ``frm_data`` holds a marker (``SFH_MK_*`` layout).
   * - ``frm_first``, ``frm_last``
     - 1, 1
     - First and last word of a frame.
   * - ``frm_data``
     - 128
     - Message-area word, byte 0 in bits 7:0.
   * - ``frm_bytes``
     - 5
     - Valid bytes in this word, 1 to 16.
   * - ``frm_line``
     - 2
     - Line of the frame, valid with every word.
   * - ``frm_first_seq``
     - 64
     - Sequence number of message 0 of the frame (``N`` for a snapshot), valid with every word.
   * - ``frm_count``
     - 16
     - Message count from the header, valid with every word.
   * - ``frm_keep``
     - 185
     - Five keep intervals, valid with every word.

Keep interval ``j`` occupies ``frm_keep[37*j +: 37]`` with fields ``lo`` (bits 15:0), ``hi`` (31:16), ``class`` (34:32) and ``gap`` (36:35). Message index ``i`` is kept when ``lo <= i < hi`` for some interval, and then carries that interval's class and gap. Intervals are disjoint. An interval with ``lo == hi`` is empty. A snapshot frame has one interval covering every record with class ``SNAP``.

A frame with no kept message is never sent. Markers are sent between frames, or between words of a frame. A message item is placed by the word holding the message's last byte. A marker follows every message that ended in earlier words and precedes every message that ends in its word or later. The splitter budget counts from that word. Field extraction reads the first 71 bytes of the body, because a field may start at offset 63 and run for 8 bytes.

.. list-table::
   :header-rows: 1

   * - Marker
     - Fields
     - Meaning
   * - ``FRAME_END`` (1)
     - bit 4 good, bit 5 cut-through, bits 7:6 line, bits 23:8 kept message count, bits 127:64 ``expected`` after the frame
     - Sent after the last word of every frame. For a bad cut-through frame ``expected`` is the rolled-back value. A bad cut-through frame that was cut short has no word flagged ``frm_last``, and its ``FRAME_END`` closes it.
   * - ``GAP_SET`` (2)
     - bits 5:4 gap entry, bits 7:6 state (free, held, real, lost), bits 55:8 count, saturated at 2^48 - 1, bits 127:64 first missing sequence number
     - A gap entry changed: opened as real, shrank, closed (free) or was declared lost.
   * - ``SESSION`` (3)
     - bits 55:8 low bits of the new ``expected``, bits 127:64 new session
     - Session change. Every open gap has already been reported lost.

Items after the splitter
========================

``sfh_msx``, ``sfh_sym`` and ``sfh_spc`` pass items on ``it_valid``, ``it_ready`` and ``it_data`` (``SFH_ITEM_W`` bits, ``SFH_ITEM_*`` layout). An item is a message (kind bit 0) or a marker (kind bit 1, payload in the marker field). ``loc_wr_valid`` stays high in the cycle ``loc_wr_done`` pulses and is low in the next cycle unless a new write follows. ``sfh_msx`` fills every field but the symbol, ``sfh_sym`` fills the symbol and the unknown-locator flag. A message with an unknown type or locator is still passed on as action ``NOOP``, because it consumes its sequence number.

Speculation controller to fair value
====================================

``sfh_spc`` holds the per-symbol states, ``ver`` and the provisional bits in flops, resolves the physical banks of every item at its state-bit stage, and issues at most one item per cycle to ``sfh_fv``. ``sfh_fv`` never stalls. ``sfh_spc`` samples ``out_accept`` through a flop, so it issues while ``out_accept`` is high and at most in the first cycle after it falls. ``sfh_out`` holds ``out_accept`` high while its record FIFO has room for every item that can be in flight, which covers 33 cycles from the sample to the record.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``fvi_valid``
     - 1
     - Item valid.
   * - ``fvi_op``
     - 3
     - ``APPLY`` (0): read ``rd_bank``, update, write ``wr_bank``, emit a record unless the message is at or below the applied point, in which case the state is copied unchanged. ``READ`` (1): read ``rd_bank`` and emit a record of it. ``SNAP`` (2): write ``wr_bank`` from the snapshot fields and emit a record. ``MARK`` (3): emit a record from the item's fields alone.
   * - ``fvi_sym``
     - 12
     - Symbol.
   * - ``fvi_rd_bank``, ``fvi_wr_bank``
     - 1, 1
     - Physical banks.
   * - ``fvi_seq``
     - 64
     - Sequence number (record sequence field for ``MARK``).
   * - ``fvi_action``, ``fvi_price``, ``fvi_size``, ``fvi_tick``, ``fvi_ask_price``, ``fvi_ask_size``
     - 3, 32, 32, 32, 32, 32
     - Message fields. For ``MARK`` the value field is ``{fvi_size[15:0], fvi_price}``.
   * - ``fvi_kind``
     - 4
     - Record kind to emit.
   * - ``fvi_hedge``
     - 2
     - Hedge class: 0 none, 1 evaluate now, 2 hold for the verdict, 3 suppressed (set pending).

``sfh_fv`` forwards on symbol and physical bank, so two items of one symbol in consecutive cycles are exact. It passes one record item per input item (none for a suppressed ``APPLY``) to ``sfh_out`` in order, as ``rec_valid``, ``rec_kind``, ``rec_sym``, ``rec_seq``, ``rec_value`` (48) and ``rec_hedge`` (2).

``fvi_op`` values 4 to 7 are not used. The ``fvi_*`` signals are driven from flops, because ``sfh_fv`` uses them for its bank read and forwarding compare in the same cycle. ``fvi_valid``, ``fvi_kind`` and ``fvi_sym`` also go to ``sfh_out`` (see `Direct signals`_).

Host table writes to the exp tables (in ``sfh_fv``) and the band table (in ``sfh_out``) need a free slot. The owner raises ``host_slot_req`` for one cycle per write, and ``sfh_spc`` leaves one issue slot empty within 8 cycles of each request. The owner performs its write when the empty slot reaches its table's stage. An owner may use an earlier empty slot that reaches its table's stage, and the slot left for its request then passes unused.

Direct signals
==============

.. list-table::
   :header-rows: 1

   * - Signal
     - From, to
     - Meaning
   * - ``gap_active``
     - arb to out
     - A gap is open or in B-wait, or a dropped range is outstanding.
   * - ``arb_expected``, ``arb_session``, ``arb_session_valid``, ``arb_open_gaps``, ``arb_lost_*``
     - arb to out
     - Status registers.
   * - ``spc_commit``
     - spc to arb, out
     - Commit point ``C``.
   * - ``spc_walks_pending``
     - spc to arb, out
     - A walk is pending or running.
   * - ``spc_walk_low``
     - spc to arb
     - Lowest sequence number of a row still needed by a walk (``spc_commit`` when none).
   * - ``spc_taken``
     - spc to arb
     - Pulses: a ``FRAME_END`` (bit 0) or a lost report (bit 1) has been taken and shows on ``spc_commit`` and ``spc_walk_low``.
   * - ``fvi_valid``, ``fvi_kind``, ``fvi_sym``
     - spc to fv, out
     - Items issued to ``sfh_fv``. The hedge gate watches them so that a pending decision waits for every earlier record of its symbol (output unit, section "Clean order").
   * - ``clean_query_sym``, ``clean_query_clean``
     - out to spc, spc to out
     - The state of one symbol, one cycle after the query, for the evaluation of pending hedges.
