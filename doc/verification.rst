==========================
Scheelite-FH test plan
==========================

The top-level testbench ``sfh_tb`` drives ``sfh_top`` at its ports only and checks every record, hedge and gap request against the C reference model described in the reference model document. It is written from the interface specification. One Verilator binary holds every test, and a test is chosen at run time with ``+test=NAME`` and ``+seed=N``.

Testbench
=========

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Role
   * - ``sfh_tb``
     - Clock (2.56 ns), ``rst_n`` asserted between clock edges, line A and B drivers, recovery-stream driver, APB4 master, the tests and the end-of-run checks.
   * - ``sfh_tb_scoreboard``
     - Record, hedge and gap-request monitors, and the three invariants below.
   * - ``sfh_tb_agent``
     - Behavioral request agent. It takes each gap request and queues the answer on the recovery stream through the venue's retransmission builder.
   * - ``sfh_tb_pkg``
     - Agent modes.
   * - ``run_top.sh``
     - Runs the test list and sums up the result lines.

The line drivers take one beat per cycle per line from the venue generator, with no backpressure. Every beat that reaches a port is also passed to the model's frame monitor, so the model classifies exactly the frames the block saw, including those the testbench corrupts itself. The recovery driver honours ``s_r_tready``, can insert idle cycles between beats, and passes accepted beats to the same monitor. ``m_rec_tready`` and ``m_gap_tready`` are drawn every cycle with a per-test probability. Every APB write of the testbench is also written to the model. The master checks ``pslverr`` on every access, and waits at most 64 cycles for ``pready``.

Every test runs with assertions and the bound checkers on, random initial state (``--x-assign unique``, ``--x-initial unique``, ``+verilator+rand+reset+2``), a fixed seed and a cycle watchdog (600,000 cycles unless ``+max_cycles`` says otherwise). It prints one final line, ``PASS name`` or ``FAIL name: reason``.

Agent modes
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Answer
   * - full
     - Every request, whole, after the delay.
   * - partial
     - The first attempt gets its first half in frames of two messages. A retry gets the rest.
   * - split
     - Every request, whole, one message per frame.
   * - dup
     - Every request twice, 40 cycles apart.
   * - overlap
     - The range and as many already delivered sequence numbers before it, so the frame is half duplicate and half fill.
   * - reverse
     - Holds two first requests, then answers the later gap first and the earlier one last.
   * - late
     - Nothing until the block reports the gap lost, then the whole range.
   * - never
     - Nothing.
   * - mix
     - Full, partial, split or dup, drawn per request, with a delay drawn between the limits.

Invariants
==========

The scoreboard checks three invariants on every run.

Commit once, in order
---------------------

Records follow the record semantics of the interface specification (section Records). The committed value of a sequence number is its last message record. A ``COMMITTED`` record is final at once. ``PROVISIONAL`` records wait for their ``VERDICT``, which finalizes them when good and voids them when bad. ``SPECULATIVE`` records become final at the next ``COMMIT`` unless a later record for the same sequence number replaces them. ``REPLAY`` records become final at their symbol's ``SYM_COMMIT``.

A second message record for a sequence number that is already final, a record while a provisional one waits, and a second replay before ``SYM_COMMIT`` are failures. Per symbol, records become final in increasing sequence order. At the end of the run the stream is quiet and ``STATUS`` shows no gap, no walk and no open entry. Every sequence number from the session start to the venue's last one then has exactly one final record if the model gives it one, and none otherwise. Sequence numbers inside a ``LOST`` interval have no record.

A ``LOST`` record voids the ``SPECULATIVE`` records beyond its interval, because every symbol turns stale there and those records never reach a ``COMMIT``. A ``SPECULATIVE`` record inside the interval is a failure. ``LOST``, ``SESSION`` and ``RESTORE`` records are passed to the model, which refuses an interval that overlaps an earlier one, starts below the applied reference, or holds a message offered in a good frame (the strict check, off only where the block may drop good frames itself).

No hedge during a gap
---------------------

A gap is open at the ports from the first cycle its first request is valid until the ``COMMIT`` or ``LOST`` record that ends it. A symbol is also shut from its first ``REPLAY`` record (or the last ``COMMIT`` before it) to its ``SYM_COMMIT``, from a ``STALE`` record to its ``RESTORE``, and every symbol from a ``LOST`` or ``SESSION`` record to its ``RESTORE``. Records pass the output FIFO after the hedge gate, so the end of each window is taken back to the start of the run of valid record cycles that ends at the closing record, less 24 cycles (the latency budget from the speculation controller to the record port, 2 + 18 + 3 cycles, rounded up). A hedge inside a window is a failure.

In tests without gaps (``exact`` below) every final message record goes through the model's hedge rule in finalization order, and the hedges seen must equal the predicted ones per symbol, value and direction. In tests with gaps the reference of a symbol is not known after suppression, so each hedge after a symbol's first must be more than the band from the previous one and point the right way, and at the end every symbol's committed value must lie within the band of its last hedge.

Bit-exact state
---------------

Every final message record must carry the symbol and value the model gives for its sequence number. For each symbol that the model holds clean at the end, its last final record must sit at the model's applied point and carry the model's fair value. A good ``VERDICT`` must match a good frame offered on line A or B with the same end, and a bad one a bad frame on line A or B whose header range holds its sequence number (the header is parsed by the testbench, because the model does not decode bad frames). A ``COMMITTED`` record inside the range of a later ``VERDICT`` is a failure. ``CORRECTION`` records must come one per symbol of the voided records, in the order of their first record, before the next message record, each with the model's committed value and applied point at the verdict. ``SYM_COMMIT`` must sit at the symbol's last final record. ``COMMIT`` must lie beyond every speculative record it finalizes.

Gap requests must carry the current session, a nonzero count, zero reserved bits and no committed sequence number. Retries must follow one another by attempt number, no sooner than ``REQ_TIMEOUT`` after the previous acceptance and never past ``RETRY_LIMIT``. A gap must be declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of its first request, plus the cycles its requests waited on ``m_gap_tready``.

Registers at the end
--------------------

``ID``, ``STATUS``, ``EXPECTED`` and ``COMMIT`` are read at the end. ``COMMIT`` must equal ``EXPECTED``, and in directed tests that end without a loss ``EXPECTED`` must equal the venue's next sequence number.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Counter
     - Expected value
   * - line ``FRAMES`` to ``COUNT``
     - the model's verdicts of the frames seen at that line's port. With ``FIFO_OVF`` allowed, only ``FRAMES`` and the header counters.
   * - line ``FIFO_OVF``
     - zero unless the test allows overflow
   * - line ``UNKNOWN_TYPE``, ``UNKNOWN_LOC``, ``MESSAGES``, ``DUPLICATE``, ``RETIRED``, ``DROPPED``
     - model counts, in line A tests without gaps only
   * - ``RECORDS``, ``HEDGES``, ``CORRECTIONS``, ``FLIPS``, ``WALKS``, ``LOST``, ``SESSIONS``
     - records and hedges seen at the ports
   * - ``REQUESTS``, ``RETRIES``
     - gap requests accepted, by attempt
   * - ``GAPS``
     - zero in tests without gaps, never below ``REQUESTS``
   * - ``REPLAYED``
     - never below the ``REPLAY`` records seen
   * - ``SUPPRESSED``
     - zero in tests without gaps
   * - ``LATE_SNAPS``, ``WINDOW``
     - zero

Tests
=====

The seeds are those of the test list in ``dv/tests.mk``. ``make test-top`` builds the binary in ``build/tb/default`` (about two minutes) and runs the list (about two minutes more on an idle machine). Tests listed in ``dv/tests/known_failures.txt`` still run and print their result, but do not fail the target.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``dr15_row_layout``
     - 1
     - The replay row fields of ``sfh_params.vh`` follow each other from bit 0 and end at or below 128 bits, the depth is 2 to the slot width, and the tag holds sequence bits 28 to 13. No traffic.
   * - ``smoke``
     - 11
     - Line A only, 40 frames in order, 16 symbols, records never stalled, exact hedges. An unmapped read and a write with partial strobes must end with ``pslverr``, and the write must change nothing.
   * - ``random_a``
     - 12
     - Line A only, 400 frames of random traffic with unknown types and locators, foreign conditions, heartbeats and 802.1Q tags, ``m_rec_tready`` high 70% of cycles, exact hedges.
   * - ``latency``
     - 13
     - Line A only, 80 frames with idle gaps, every message known. Measures the latency target.
   * - ``gap_fill``
     - 14
     - Line A only, frame 10 dropped on both lines, line B idle, so the gap becomes real after B-wait. Here and in the other tests with line B idle, ``BWAIT`` is set to 150 cycles, because a 470-cycle hold of short frames fills the 16 descriptors of the line FIFO. Full answer after 300 cycles. The run must produce ``SPECULATIVE``, ``COMMIT``, ``REPLAY`` and ``SYM_COMMIT`` records.
   * - ``replay_live``
     - 15
     - As ``gap_fill`` with two symbols and a split answer after 500 cycles, so live messages arrive for symbols being replayed. ``REPLAY`` and ``SYM_COMMIT`` records are required.
   * - ``half_dup``
     - 16
     - One real gap answered in overlap mode, a recovery frame half duplicate and half fill.
   * - ``bad_fcs_cut``
     - 17
     - Lines A and B, B lagging 150 cycles. Frames 10 and 25 have a bad FCS on line A only, so the cut-through frame gets a bad ``VERDICT``, ``CORRECTION`` records follow and line B delivers the range again. ``CORRECTION`` records are required.
   * - ``bad_length_cut``
     - 28
     - As ``bad_fcs_cut`` with a message length running past the payload in frames 10 and 40 and a header count off by one in frame 25, all on line A only.
   * - ``bad_fcs_single``
     - 29
     - As ``bad_fcs_cut`` with one message per frame and every message known, bad FCS on line A in frames 10, 30 and 50. ``CORRECTION`` records are required.
   * - ``dr01_postgap_bad_fcs``
     - 18
     - One real gap answered 60 cycles after the request. The next frame built after the request has a bad FCS on line A, so a post-gap frame fails around the last fill. A second gap must open for its range.
   * - ``dr02_reverse_fill``
     - 19
     - Three symbols, frames 10 and 14 dropped, so one symbol lies in both post-gap intervals and in the later fill. The agent answers the later gap after 100 cycles and the earlier one after 400. ``REPLAY`` records are required.
   * - ``dr06_bad_locator``
     - 20
     - Four symbols, frame 10 dropped. The testbench replaces the first locator of the 13th line A frame (post-gap) with symbol 1's locator and sets a bad FCS. Once ``REPLAY`` records appear, it does the same to the next line A frame, a cut-through frame for a symbol that is walking.
   * - ``dr08_walk_live``
     - 21
     - Three symbols, frame 10 dropped and answered after 600 cycles. Once ``REPLAY`` records appear, the next frame built is dropped on both lines, a new loss during the walks with live traffic for the walking symbols. A second gap must open.
   * - ``fill_commit_latency``
     - 22
     - 64 symbols, band zero, frame 10 dropped, full answer after 300 cycles. Measures the resume target.
   * - ``replay_rate``
     - 23
     - Four symbols, line A at full rate (no idle slots, up to 40 messages per frame, no heartbeats), frame 8 dropped and answered after 1,500 cycles. Measures the replay target.
   * - ``reset_mid``
     - 24
     - Lines A and B with 1% loss each and the agent in full mode. ``rst_n`` is asserted between edges in mid-traffic. No output handshake may be valid in reset. From the release on, both lines present a beat every cycle and the recovery stream holds a beat valid. ``ID`` is read in the first cycles out of reset, ``s_r_tready`` and every output valid must stay low, and after the sweep every line A and B counter must read zero. A second run of 100 frames on a fresh venue then gets every check. The recovery counters are not compared in this test, because the held beat is taken when the block is ready again.
   * - ``agent_random``
     - 25
     - Lines A and B, B lagging 200 cycles, 1% loss per line, 1% dropped on both, 0.5% corrupted per line with every corruption kind, 500 frames. Agent in mix mode with delays of 100 to 1,500 cycles, ``REQ_TIMEOUT`` 6,000 and ``RETRY_LIMIT`` 2. ``m_rec_tready`` high 90% and ``m_gap_tready`` 80% of cycles, recovery idle 20% of beats. FIFO overflow is allowed and the strict lost check is off.
   * - ``late_fill``
     - 26
     - One real gap, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 1, agent in late mode. The gap must be retried once and declared lost, and the late answer must be dropped. ``LATE_FILLS`` and recovery ``DROPPED`` must both equal the late answer's frames, and ``LOST[0]`` must hold the interval.
   * - ``snapshot_restore``
     - 27
     - As ``late_fill`` with the agent silent, so every symbol turns stale. 300 cycles after the ``LOST`` record a snapshot of all 8 symbols as of ``EXPECTED`` less one goes out on the recovery stream in frames of three records. Eight ``RESTORE`` records are required, each with the model's value, and ``LATE_SNAPS`` must read zero.

Targets
=======

Each target is measured by its test and a miss fails the test. The limits are those of the specification.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Target
     - Limit
     - Measured as
   * - Latency
     - 48 cycles
     - ``latency``: for every good line A frame whose first message has a record, the cycle that record is taken at the port less the cycle the frame's first beat is sampled. The worst frame counts.
   * - Replay rate
     - 0.6 per cycle
     - ``replay_rate``: ``REPLAY`` records divided by the cycles from the first to the last of them, with live traffic running. At least 100 records are needed for a measurement.
   * - Resume after the last fill
     - 16 cycles
     - ``fill_commit_latency``: cycles from the record of the last fill message at the port to the ``COMMIT`` record, and to the first hedge after it. The specification counts from the fill message passing the speculation controller, which is not visible at the ports. Both the fill record and the ``COMMIT`` record leave through the same pipeline, so their distance stands for the flip delay, and the hedge leaves the gate directly.

Cover points
============

The tests above are the cover points. A test that did not reach its case fails with "the run produced no ... record" or "did not happen". Functional coverage collection is not built yet.

Limits of the checks
====================

The symbol state banks are not visible at the ports, so the final state is compared through the last final record of each symbol (fair value and applied point). Book fields and the tick are compared only through the fair values they produce. The gate windows are taken from the record stream with the skew allowance above, so a hedge fired within that allowance of a window's end is not caught. Session changes, the window limit, a fifth gap and ``INIT_STALE`` have no test in the list yet.

Options
=======

``+trace`` prints every frame seen, every control record and every gap request. ``+apb_trace`` prints every APB cycle. ``+symbols=N`` overrides the symbol count of a test and ``+snap_shift=N`` moves the snapshot point of ``snapshot_restore``, both for exploring outside the list.
