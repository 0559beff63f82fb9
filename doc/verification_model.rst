=====================================
Scheelite-FH reference model and venue
=====================================

The reference model is a transaction-level C model of the block written from the interface specification. It has no cycle timing, no pipeline and no speculation. Testbenches reach it through the DPI package ``sfh_dpi_pkg`` (``dv/tb/sfh_dpi_pkg.sv``), which works on one model and one venue per simulation. The C sources are ``dv/c/sfh_model.c``, ``dv/c/sfh_venue.c`` and the glue ``dv/c/sfh_dpi.c``. They are compiled as C11 with gcc and linked into the Verilator binary as a library, because Verilator would compile them as C++.

Model
=====

Configuration mirror
--------------------

Every APB write the testbench makes is also passed to ``sfh_model_apb_write``. The model keeps the header offsets, ``TS_SHIFT``, ``TYPE_OFF``, the group filter, the type table, the locator table as the host placed it, the three exp tables, the band table and ``CTRL``.

Frame decoding
--------------

``sfh_model_decode`` classifies a frame by the drop rules of the interface specification (section Frames, Drop rules) and returns 0 for a good frame or the index of the line counter that counts it. For a good frame it returns the session, first sequence number, header count and every message in normalized form, with flags for an unknown type, an unknown locator and a no-op by condition. ``FIFO_OVF`` depends on timing and is never returned.

``sfh_model_frame`` does the same and offers good frames to the in-order reference. The message of a sequence number is taken from the first good frame offered that carries it, on any line. Snapshot records are kept per symbol and ``N``.

In-order reference
------------------

The first good frame offered on line A or B starts the session. Messages are then applied in sequence order, one symbol state per symbol, with the arithmetic of the interface specification (section Fair value). The reference advances only when the testbench asks for a sequence number (``sfh_model_expect`` or ``sfh_model_advance``), and it stops with ``SFH_M_PENDING`` at the first sequence number that is neither offered nor inside a reported lost interval.

The block's timing decides which ranges are lost, so the model takes ``LOST``, ``SESSION`` and ``RESTORE`` records from the testbench.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Call
     - Effect
   * - ``sfh_model_lost``
     - Marks the interval lost and makes every symbol stale from the commit point at the report, taken as the first sequence number at or above the reference point that is neither offered nor lost, or the interval's first if that is lower. A gap declared lost while an older one is open therefore leaves no record for the older gap's fill. The call fails if the interval overlaps an earlier one, starts below the reference point, or (with the strict check, on by default) holds a sequence number offered in a good frame.
   * - ``sfh_model_session``
     - Retires the current session, makes every symbol stale and restarts the reference at the new ``expected``. The high bits of ``expected`` are recovered from the frames offered for the new session.
   * - ``sfh_model_restore``
     - Takes a restore that the snapshot rules predicted, sets the symbol from the snapshot record as of ``N`` and applies its messages above ``N`` that the reference had already passed. It fails for a restore that was not predicted.

Staleness is kept as events in the order the block reports them. A lost interval or session change makes every symbol stale for the sequence numbers from its commit point on, a restore makes its symbol fresh above its ``N``, and the latest event covering a sequence number decides whether a message of that symbol has a record. A stale symbol produces no expected record. A message at or below the applied point of a restored symbol produces none either, so a fill older than the snapshot only consumes its number.

Recovery-stream frames
----------------------

Each recovery frame is decided when the testbench offers it, against the block events passed in so far. A frame of a session other than the current one is a late fill. So is a frame of the current session that keeps no message (every one is offered already or lost) and reaches into one of the last four lost intervals. A frame that keeps a message is not late, whatever else it holds.

Each record of a snapshot frame with action ``SNAPSHOT`` is decided by the rules of the interface specification (section Snapshots), in their order: ignored if its symbol is not stale, late if ``N`` is below the highest last number of a lost interval of the session, late if ``N + 1`` is below the oldest row held, and otherwise a restore, after which the symbol is no longer stale. The oldest row held is computed from the highest sequence number offered, with 256 numbers of margin either way, and a record inside that margin is counted as undecided. A test that knows the frames offered above some number are still held in their FIFOs, as a frame beyond a gap in B-wait is, gives that number with ``sfh_model_passed_end``, and the next snapshot frame is then decided against it with no margin. ``sfh_model_recovery_counts`` gives the late fills, the late and ignored snapshot records, the predicted restores still without a ``RESTORE`` record, and the undecided records. The strict lost check must be turned off in tests where good frames can be dropped inside the block (FIFO overflow, a missing gap entry, the window limit).

Hedge rule
----------

``sfh_model_hedge_rule`` gives the decision for one committed value. A symbol with no reference takes the value as its reference without a hedge. Otherwise a hedge fires when the value differs from the reference by more than the band, and the reference then becomes the value. The gate conditions (``HEDGE_EN``, gaps, symbol state) are left to the testbench.

Arithmetic helpers
------------------

``sfh_model_recip``, ``sfh_model_microprice``, ``sfh_model_alpha``, ``sfh_model_ewma``, ``sfh_model_apply`` and ``sfh_model_snap`` are exported for unit testbenches. ``sfh_model_apply`` returns 0 and leaves the state unchanged for a message at or below the applied point. A snapshot record with a zero size leaves ``fv`` invalid, and the model then keeps the ``fv`` field at zero. The specification leaves that field open, so testbenches do not compare it. The DPI calls pass a state entry as the 274-bit vector of the ``SFH_SST_*`` layout.

Venue
=====

The venue generator keeps random-walk books for 1 to 4,096 symbols (64 by default) with random distinct 32-bit locators, plus a few locators that are never placed. Timestamps are in nanoseconds. About 30% of the steps between messages are 0 to 3 ns and 30% of messages go to four hot symbols, so same-symbol messages often come back to back.

Message encoding
----------------

``TYPE_OFF`` is 0 and ``TS_SHIFT`` is 0.

.. list-table::
   :header-rows: 1
   :widths: 12 14 12 62

   * - Code
     - Action
     - Length
     - Layout
   * - ``0x42``
     - ``BID``
     - 22
     - locator at 2, price at 6, size at 10 (4 bytes each), time at 14 (8 bytes), big-endian
   * - ``0x41``
     - ``ASK``
     - 21
     - time at 1, locator at 9, size at 13, price at 17, little-endian
   * - ``0x55``
     - ``SIDE``
     - 32
     - side byte at 1 (``0x42`` bid, ``0x53`` ask), then as ``0x42``, padded
   * - ``0x54``
     - ``TRADE``
     - 22
     - condition byte at 1 (``0x52`` regular, ``0x58`` other), then as ``0x42``
   * - ``0x53``
     - ``SNAPSHOT``
     - 32
     - locator at 4, bid price 8, bid size 12, ask price 16, ask size 20, time at 24
   * - ``0x5A``
     -
     - 16
     - not in the type table, random body

Configuration
-------------

``sfh_venue_apb_count`` and ``sfh_venue_apb_get`` give the configuration as a list of APB writes: the type table, one group filter entry, every locator, the exp tables for the chosen ``tau``, the bands, and ``CTRL`` last. Locators are placed by two-choice placement with random relocation into set ``h0`` of bank 0 or set ``h1`` of bank 1, and what does not fit goes to the stash. All 4,096 locators place at full load.

Frames and lines
----------------

Frames carry Ethernet, an 802.1Q tag on a random share of frames, IPv4 with a correct checksum and UDP to the configured group. The payload is a MoldUDP64 header and 1 to ``max_msgs`` messages up to ``max_payload`` bytes, or a heartbeat. Short frames are padded to 60 bytes.

Every source frame is placed on line A at line rate (8 bytes a cycle and 3 idle cycles between frames, plus random idle gaps) and on line B ``lag_b`` cycles later. Each line loses or corrupts its copy independently, and a drop on both lines makes a gap real. Corruption kinds are a bad FCS flag, a bit flip (always with a bad FCS), truncation after the headers, a wrong IPv4 protocol, a wrong IPv4 checksum, a wrong UDP length, a message length past the payload, a header count off by one, and a destination port that misses the filter. The directed mode scripts a frame by index (both lines, A only, B only, dropped on both, corrupted on one or both lines), and ``sfh_venue_session_at`` starts a new session at a frame.

``sfh_venue_line_beat`` must be called for every cycle of a line in increasing order, line A before line B. A frame is reported through ``sfh_venue_pop_offered`` at its last beat, so frames reach the model in the order they end.

Recovery frames
---------------

``sfh_venue_build_retx`` queues retransmission frames of any range the venue has sent in the current session, split at random. ``sfh_venue_build_snapshot`` queues snapshot frames with the venue's book of each symbol as of ``N``. The request agent takes recovery beats with ``sfh_venue_r_peek`` and ``sfh_venue_r_next``, and a frame is reported as offered when its last beat is taken.

Checks
======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Make target
     - Runs
   * - ``model-selftest``
     - ``dv/c/sfh_model_selftest.c``: the reciprocal table, microprice, alpha and EWMA against double precision, 10^6 updates of one symbol against exact ``exp`` and an exact microprice (within 2^-8 price units), the applied-point rule, state packing, the hedge band, placement of 4,096 locators, venue frames through the decoder with every corruption kind reaching its counter, and the recovery rules: staleness after a loss, each late-snapshot rule at its boundary, a repeated record ignored, the values after a restore against an independent replay, a late fill, a gap lost while an older one is open, and a restored symbol made stale by a later loss.
   * - ``unit-fv``
     - The ``sfh_fv`` testbench (below) on seven fixed seeds.

sfh_fv testbench
----------------

``dv/unit/fv/tb_sfh_fv.sv`` drives the ports of ``sfh_fv`` as ``sfh_spc`` would and keeps a shadow state per symbol and physical bank. Each item's expected record is computed through the model when the item is issued, so the shadow follows issue order exactly. The testbench runs the reset sweep, loads the exp entries that small tick deltas use, and then issues random items. Every record is compared in kind, symbol, sequence, value and hedge class, and a record more than 64 cycles late fails the test.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Test
     - Traffic
   * - ``random``
     - 8 symbols, 30% idle cycles, all four ops, random banks
   * - ``burst``
     - 2 symbols, mostly back-to-back items of one symbol
   * - ``flip``
     - 4 symbols, 60% of items write the other bank, many reads
   * - ``snap``
     - 25% snapshots
   * - ``exp``
     - exp table writes under dense traffic, about 300 a run
   * - ``wide``
     - all 4,096 symbols, many reads of swept state

During an exp table write the testbench issues an item every cycle except one empty slot, given 1 to 7 cycles after ``host_slot_req``. The model's table is updated at that slot, so items before it use the old entry and items after it the new one.

The testbench takes these readings where the microarchitecture specification is silent: ``READ`` emits the applied point of the bank read as its sequence, ``SNAP`` emits ``N``, ``exp_wr_valid`` is held with its table, address and data until ``exp_wr_done``, and the ``fv`` field after a snapshot with a zero size is not compared until a later observation makes it valid.

Not covered
-----------

Reset in mid-traffic is not run on the ``sfh_fv`` testbench. The model does not predict ``FIFO_OVF``, record kinds or record timing. Its recovery decisions take the testbench's order of events for the block's, so they hold only when snapshots and late fills are kept away from ``LOST`` and ``SESSION`` records.
