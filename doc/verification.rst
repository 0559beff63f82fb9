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

Every retransmission carries the session of the request it answers, so an answer that goes out after a session change is a frame of the retired session.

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
   * - script
     - Holds the first requests of a round until the round's count has arrived, then answers them in a given order, each in its own style, ``delay_min`` plus 250 cycles per place in the order (the step is a test setting). The styles are full, partial (the first half in frames of two messages, the rest on a retry), split, span (one retransmission from the first missing number of the round's previous gap in sequence order to the end of this one, so it covers a gap, a delivered range and this gap), dup, slow (whole, after a fixed delay longer than ``REQ_TIMEOUT``), never, late (whole, after the ``LOST`` or ``SESSION`` record that ends the gap) and partial-silent (the first half, nothing on retries). Requests after the last round are answered whole.
   * - shuffle
     - Every request, whole, after the delay, one message per frame with the frames in random order.

Invariants
==========

The scoreboard checks three invariants on every run.

Commit once, in order
---------------------

Records follow the record semantics of the interface specification (section Records). The committed value of a sequence number is its last message record. A ``COMMITTED`` record is final at once. ``PROVISIONAL`` records wait for their ``VERDICT``, which finalizes them when good and voids them when bad. ``SPECULATIVE`` records become final at the next ``COMMIT`` unless a later record for the same sequence number replaces them. ``REPLAY`` records become final at their symbol's ``SYM_COMMIT``.

A second message record for a sequence number that is already final, a record while a provisional one waits, and a second replay before ``SYM_COMMIT`` are failures. Per symbol, records become final in increasing sequence order. At the end of the run the stream is quiet and ``STATUS`` shows no gap, no walk and no open entry. Every sequence number from the session start to the venue's last one then has exactly one final record if the model gives it one, and none otherwise. Sequence numbers inside a ``LOST`` interval have no record.

A ``SESSION`` record ends the old session for the scoreboard. Its final records must all have been compared with the model by then, its ``SPECULATIVE`` records are void, and its records are set aside, because the new session numbers its messages again. The tests with a session change also count the message records after the ``SESSION`` record, which must be zero because every symbol is stale and no snapshot is sent.

A ``LOST`` record voids every ``SPECULATIVE`` record that is not final yet, because every symbol turns stale and those records never reach a ``COMMIT``. A ``SPECULATIVE`` record inside the interval is a failure. ``LOST``, ``SESSION`` and ``RESTORE`` records are passed to the model, which refuses an interval that overlaps an earlier one, starts below the applied reference, or holds a message offered in a good frame (the strict check, off only where the block may drop good frames itself), and refuses a restore that the late rules say the block must discard or ignore.

No hedge during a gap
---------------------

A gap is open at the ports from the first cycle its first request is valid until the ``COMMIT`` or ``LOST`` record that ends it. A gap filled while a later gap is open sends no record, because only the last gap to close sends a ``COMMIT``. It is taken as closed at the ``LOST`` record of that later gap when good frames received after its first request hold its whole range. A symbol is also shut from its first ``REPLAY`` record (or the last ``COMMIT`` before it) to its ``SYM_COMMIT``, and every symbol from a ``LOST`` or ``SESSION`` record to its ``RESTORE``. Records pass the output FIFO after the hedge gate, so the end of each window is taken back to the start of the run of valid record cycles that ends at the closing record, less 24 cycles (the latency budget from the speculation controller to the record port, 2 + 18 + 3 cycles, rounded up). A hedge inside a window is a failure.

At the end of the run every hedge is also checked against the committed values of its symbol. These are the final message records, a ``SPECULATIVE`` value replaced before its ``COMMIT`` excluded, and the values of ``RESTORE`` records the model accepts, ordered by the ``LOST`` and ``SESSION`` records before them and then by sequence number. A hedge must carry one of them, and the hedges of a symbol must follow that order. A value from before a ``LOST`` or ``SESSION`` record may not leave after that record. Once a ``COMMIT`` record has made speculative records of a symbol final, no value of the symbol older than the newest of them may leave. A ``COMMIT`` record counts for every hedge taken up to 24 cycles before it, the skew allowance above.

In tests without gaps (``exact`` below) every final message record goes through the model's hedge rule in finalization order, and the hedges seen must equal the predicted ones per symbol, value and direction. In tests with gaps the reference of a symbol is not known after suppression, so each hedge after a symbol's first must be more than the band from the previous one and point the right way, and at the end every symbol's committed value must lie within the band of its last hedge.

Bit-exact state
---------------

Every final message record must carry the symbol and value the model gives for its sequence number. For each symbol that the model holds clean at the end, its last final record must sit at the model's applied point and carry the model's fair value. A good ``VERDICT`` must match a good frame offered on line A or B with the same end, and a bad one a bad frame on line A or B whose header range holds its sequence number (the header is parsed by the testbench, because the model does not decode bad frames). A ``COMMITTED`` record inside the range of a later ``VERDICT`` is a failure. ``CORRECTION`` records must come one per symbol of the voided records, in the order of their first record, before the next message record, each with the model's committed value and applied point at the verdict. ``SYM_COMMIT`` must sit at the symbol's last final record, or at its restore point with the restored value when no message record has followed its ``RESTORE``. ``COMMIT`` must lie beyond every speculative record it finalizes. A symbol whose state at the end is the one its last ``RESTORE`` set is compared with that record instead of a message record.

Gap requests must carry the current session, a nonzero count, zero reserved bits and no committed sequence number. Retries must follow one another by attempt number, no sooner than ``REQ_TIMEOUT`` after the previous acceptance and never past ``RETRY_LIMIT``. A gap must be declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of its first request, plus the cycles its requests waited on ``m_gap_tready``. Because the waiting cycles extend the limit, this invariant cannot fail on a request sink that never accepts, and only ``gap_sink_never_ready`` checks that case.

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
   * - ``LATE_SNAPS``
     - the snapshot records that the model decides are late or ignored (zero in tests without snapshots)
   * - ``LATE_FILLS``
     - in the recovery tests, the recovery frames that the model decides are late fills
   * - ``WINDOW``
     - zero, or the value given in the test's row

The end-of-run checks of ``UNKNOWN_TYPE``, ``UNKNOWN_LOC``, ``MESSAGES`` and ``DROPPED`` therefore run only in tests that drive line A alone and have no gap. A test with gaps or line B checks these counters only where it reads them itself, as ``unknown_in_bad_cut`` and ``window_trigger_frame`` do.

Tests
=====

The seeds are those of the test list in ``dv/tests.mk``. ``make test-top`` builds one binary per build in ``build/tb/BUILD`` and runs that build's list (see `Builds`_). Tests listed in ``dv/tests/known_failures.txt`` still run and print their result, but do not fail the target.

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
     - Line A only, frame 10 dropped on both lines, line B idle, so the gap becomes real after B-wait. The tests with line B idle run with the reset ``BWAIT`` of 470 cycles, which the line FIFO of 256 descriptors holds. Full answer after 300 cycles. The run must produce ``SPECULATIVE``, ``COMMIT``, ``REPLAY`` and ``SYM_COMMIT`` records.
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
   * - ``lineb_loss``
     - 30
     - Use case 1 acceptance. Lines A and B, 1% loss per line drawn independently, never on both lines (a frame drawn lost on both goes out on line B), line B lagging A by a lag drawn from the seed between 0 and 390 cycles (338 for seed 30), up to 60 messages in frames up to 1,400 bytes of payload, 700 frames. Hedge suppression is measured per line A loss as described under Targets. FIFO overflow is not allowed.
   * - ``lineb_lag_sweep``
     - 31
     - DR-04 and DR-12. Three runs with reset between them, line B lagging 100, 250 and 390 cycles, full 1,400-byte frames with no heartbeats, frames 10, 26, 42, 58 and 74 on line B only and frames 18 and 50 on line A only. The suppression target is measured per run.
   * - ``multi_gap``
     - 32
     - Line A only, ``REQ_TIMEOUT`` 2,500, no heartbeats. Eight rounds of two to four frames dropped three frames apart, so that every gap of a round is open at once. The agent in script mode answers the six rounds of three gaps in the six orders, with one full, one partial and one span answer per round, then a round of four (split, dup, span and partial answers, in the order 2, 0, 3, 1) and one of two. At least four gaps must be open at once at the request port, a partial answer must lead to a retry, and every round must be requested.
   * - ``timeout_retry``
     - 33
     - Line A only, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 2, six losses 150 frames apart, answered slow (after 2,600 cycles), partial, full after 1,900 cycles, never, late and partial-silent. Each gap's first request at the port and its ``COMMIT`` or ``LOST`` record give its lifetime, which must stay within the limit. Three ``LOST`` records are required, and ``LATE_FILLS`` and recovery ``DROPPED`` must equal the late answer's frames.
   * - ``overflow_two_gaps``
     - 34
     - Line A only at full rate, up to 40 messages per frame, ``REQ_TIMEOUT`` at its maximum and ``RETRY_LIMIT`` 0. Frames 10 and 14 are dropped and their requests never answered, so traffic pushes ``expected`` to ``C`` + 8,192. The ``LOST`` record must name the older gap and ``WINDOW`` must read one. After the ``LOST`` record the second gap is retransmitted, later requests are answered whole, and the run ends normally.
   * - ``session_reset_in_gap``
     - 35
     - DR-09. Lines A and B, line B lagging 195 cycles, frame 20 dropped on both lines and frame 26 the first of a new session starting at 1. The agent in late mode answers the request only after the ``SESSION`` record, with the old session. One ``SESSION`` record, no message record after it, and recovery ``RETIRED`` and ``LATE_FILLS`` equal to the late frames are required.
   * - ``session_change_no_gap``
     - 36
     - DR-19. Lines A and B, line B lagging 390 cycles, frame 30 (the old session's last) on line B only and frame 31 the first of a new session starting at 1. One ``SESSION`` record and no message record after it are required, and line B ``RETIRED`` must be nonzero.
   * - ``fifth_gap_dropped``
     - 37
     - DR-21. Line A only, frames 10, 13, 16, 19 and 22 dropped. The agent holds the first four requests and answers them 1,200 cycles after the fourth, so the frame after frame 22 has no gap entry. ``NO_ENTRY`` must be nonzero, a request must cover the range from frame 22 to the end of the next line A frame, no ``COMMIT`` record may lie above the first number of that range and at or below its end, no message of the range may be recorded after the first ``COMMIT`` record beyond it, and no hedge may fire from the first request to that record. A ``COMMIT`` record at the first number of the range commits only what lies below it.
   * - ``dr07_corrupt_sequence``
     - 38
     - DR-07. Lines A and B, line B lagging 100 cycles, frame 10 dropped on both and answered 2,500 cycles after its request. Frames 14, 20, 26 and 32 have a bad FCS on line A and a sequence field moved by 2^20, by 8,192 and more (with the count one higher) or back by 5,000 (with count 65,535). At least two of them must arrive while the gap is open, there must be one gap request and no ``LOST`` record, ``WINDOW`` must read zero, and ``GAPS`` may exceed one only by the corrupted frames, each of which can reveal one gap that line B fills in B-wait.
   * - ``dr05_snapshot_after_live``
     - 40
     - DR-05. Line A only, the first loss never answered (``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 1), then 1,500 cycles of live messages for the stale symbols. The lines pause until every frame is delivered. A snapshot of symbols 0 and 1 as of one below the end of the lost interval must be late. Symbols 0 to 3 are restored as of the end of the lost interval and symbols 4 to 7 as of 200 below the last delivered number, so the scan must apply what they logged. Eight ``RESTORE`` records are required, at least one symbol must have logged messages above its snapshot, and each restored symbol's gate stays shut until the record of its last logged message.
   * - ``dr10_restore_in_gap``
     - 41
     - DR-10. As ``dr05_snapshot_after_live`` without the pause. Symbols 0 to 5 are restored after the first loss. A second loss is answered 1,500 cycles after its request. While it is open, symbol 6 is restored as of one below the gap and symbol 7 as of the last delivered number, beyond the gap. The flip at the fill must leave both at the model's values. ``SPECULATIVE`` and ``COMMIT`` records are required, and both restores must lie between the gap's request and its ``COMMIT``.
   * - ``retrans_mid_snapshot``
     - 42
     - Corner case of the requirements. Line A only, ``REQ_TIMEOUT`` 3,000 and ``RETRY_LIMIT`` 0, the first loss never answered. After a second gap is requested, one snapshot as of one below it goes out in four frames of two records, with the retransmission of the second gap in frames of two messages and a late retransmission of the lost interval between its second and third frames. Eight ``RESTORE`` records and a ``COMMIT`` record are required, and the late retransmission must be a late fill.
   * - ``snapshot_before_loss``
     - 43
     - DR-18 and the first counterexample of the gap protocol model. Line A only, ``RETRY_LIMIT`` 0. Frames 10 and 16 are dropped, the first is answered and the second never, and a snapshot of every symbol as of the middle between them must be late. After a snapshot restores every symbol, a third gap is requested with ``REQ_TIMEOUT`` 12,000 and a fourth with 1,500, so that the fourth is declared lost first. A snapshot as of the last number of the third gap, the interval reported last but below the highest lost number, must be late. A later snapshot restores every symbol again. Sixteen ``RESTORE`` records are required.
   * - ``fill_below_snapshot``
     - 44
     - DR-20 and the third counterexample of the speculation model. Line A only, the first loss never answered. While a second gap is open, symbols 0 to 3 are restored as of one below it and symbols 4 and 5 as of the last delivered number, beyond it. A third gap opens, the second is filled 1,200 cycles after its request, so the fill reaches symbols restored above it, and the third is declared lost with no ``COMMIT`` record before it. Symbols 0 to 3 are then restored as of the last delivered number, above every row they logged. Ten ``RESTORE`` records are required.
   * - ``give_up_cleanly``
     - 45
     - Use case 3 acceptance. Lines A and B, 32 symbols, line B lagging 100 cycles, 0.5% loss per line never on both, ``BWAIT`` 300, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 1. Frames 20, 140, 260, 380 and 500 are dropped on both lines and answered never, late, full, partial and silent, and late. A snapshot while no symbol is stale must be ignored. 300 cycles after each ``LOST`` record, a snapshot of symbols 0 to 7 below the lost interval (late), one of symbols 0 to 23 as of the last delivered number, and a second one of symbols 8 to 11 (ignored) go out, so symbols 24 to 31 stay stale to the end. Four ``LOST`` and 96 ``RESTORE`` records are required, ``LATE_FILLS`` must equal the late answer's frames, and at least one hedge must fire.
   * - ``dr30_restore_behind_stall``
     - 80
     - DR-30. 16 symbols, line A only at full rate, 8 to 16 messages per frame, frame 10 dropped and never answered, ``REQ_TIMEOUT`` 2,000 and ``RETRY_LIMIT`` 1. After the ``LOST`` record later gaps are answered whole and ``REQ_TIMEOUT`` is raised to 40,000. Three times, ``m_rec_tready`` drops to 2% of cycles while eight line A frames back the message path up, and once ``EXPECTED`` equals the venue's next number, four symbols are restored as of 8,191, 8,190 and 8,000 below it. Line A then resumes at full rate and the record stream at full rate once the restore is decided. At least one line A frame must be decided between the dispatch of each snapshot frame and its restore, and 12 ``RESTORE`` records are required. Listed as a known failure.
   * - ``dr28_walk_window_long``
     - 47
     - DR-28. Eight symbols, line A only at full rate, 20 to 40 messages per frame, symbol 0 taking 90% of them, no unknown messages, frame 10 dropped and answered after 12,000 cycles, ``REQ_TIMEOUT`` 60,000 and ``RETRY_LIMIT`` 2. From the ``COMMIT`` record on, ``m_rec_tready`` is high 30% of cycles until the venue is idle, so the walks of symbol 0 hold the window base. FIFO overflow is allowed. A line A frame must be dropped while a walk holds the base, and ``REPLAY`` and ``SYM_COMMIT`` records are required. The run lasts 1,000 frames, where ``dr28_walk_window`` stops at 850. At least one gap must be lost to the window limit, and ``WINDOW`` must equal the number of ``LOST`` records that the model took as window losses.
   * - ``dr30_restore_reach``
     - 80
     - DR-30. As ``dr30_restore_behind_stall``, but line A resumes at the dispatch of each snapshot frame in frames of one message, which fit below ``N + 8193``. At least one line A frame must be decided while each restore record is on its way, and committed state must equal the model. Plusargs vary the stimulus (``+reach_early``, ``+reach_freeze``, ``+reach_pad``) and are off in the list. Listed as a known failure.
   * - ``noop_frame_bad_fcs``
     - 50
     - DR-50. 16 symbols, lines A and B, line B lagging 150 cycles (line A and the recovery stream alone in ``SFH_NO_LINEB``), no heartbeats and no random unknown messages. Frames of unknown-type and unknown-locator messages whose line A copy has a bad FCS go out with no gap open, two in a row, right after the recovery stream closed the last gap while walks or the scan ran, right after line B closed a gap in B-wait, held behind a gap in B-wait, and cut-through just before a line A loss. Each cut-through copy must end with one bad ``VERDICT`` and no message record, and ``BAD_FCS``, ``UNKNOWN_TYPE``, ``UNKNOWN_LOC`` and ``MESSAGES`` must equal the model's counts.
   * - ``walk_then_new_gap``
     - 39
     - DR-23. Four symbols, lines A and B, line B lagging 200 cycles, up to 24 messages per frame, no heartbeats, default ``BWAIT`` (470). Frame 10 is dropped on both lines and answered after 12,000 cycles, so the fill leaves long chains. At the first ``REPLAY`` record the next frame built is dropped on both lines. Its gap request must follow the first beat of the line A frame that reveals it within ``BWAIT`` + 64 cycles, at least 1,000 ``REPLAY`` records are required, a walk must still run when the request goes out, and no line FIFO may overflow.
   * - ``spc_table_write_drain``
     - 50
     - Two symbols whose messages alternate, line A only, 8 to 24 messages per frame at full rate. Frame 10 is dropped and answered 800 cycles after its request. For 400 cycles from the request, locator entries of the venue set-up are written again unchanged, so table writes take slots from the drain of the held post-gap frames. At least 16 messages must be held, they must alternate between the symbols, a table write must complete inside the drain (seen at the record port, less 24 cycles), both symbols must walk, and a ``COMMIT`` record is required.
   * - ``spc_hold_during_close``
     - 51
     - Eight symbols, line A only, 8 to 16 messages per frame at full rate, ``BWAIT`` 100. Symbol 0 takes the first message of every frame and 70% of the rest. Frame 10 is dropped and answered after 5,000 cycles, so symbol 0 walks a long chain. At its first ``REPLAY`` record the frame after the next one built is dropped, and so is the third frame after that. Later gaps are answered after 1,500 cycles. The walk must still run when the second gap's request goes out (the end of its B-wait, when the post-gap frames start to drain), so the ``REPLAY`` record of symbol 0's last row below that gap and its next ``SYM_COMMIT`` must come after the request, and that ``SYM_COMMIT`` must sit at the row. The first post-gap frame and the frame after it must start with symbol 0, and the third gap must open behind them.
   * - ``spc_snapshot_far_ahead``
     - 52
     - Line A only, session starting at 1,000,000, ``BWAIT`` 150, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 1, the first loss never answered. After the ``LOST`` record the lines pause, and symbols 0 to 6 are restored as of the last delivered number. With no gap open and ``C`` equal to ``expected``, symbol 7 is restored as of ``expected`` + 2^63 + 5, and a second snapshot of it must be ignored and counted. Traffic then resumes up to 400 frames. Eight ``RESTORE`` records are required, symbol 7's as of the far ``N``. Symbol 7 must receive messages after it and have no record for them, and the other symbols must keep committing.
   * - ``walk_close_latency``
     - 53
     - DR-26. Eight symbols, line A only, 20 to 40 messages per frame at full rate, symbol 0 with the first message of every frame and half of the rest. Frames 10, 160 and 310 are dropped and answered after 1,500 cycles. Behind every good ``VERDICT`` at which symbol 0 has caught up (see the walk-finish target), the next frame starts with the held message. That frame and the one behind it are measured against the latency target when their first record is ``PROVISIONAL``. At least one must be measured.
   * - ``walk_finish_after_stall``
     - 54
     - DR-27. As ``walk_close_latency`` without the leading symbol, and ``m_rec_tready`` is held low for 4 to 120 cycles, starting 0 to 40 cycles after every good ``VERDICT`` record while symbol 0 walks. At least one caught-up walk of symbol 0 must have a stall before its ``SYM_COMMIT``.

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
   * - Latency after a B-wait hold
     - no growth, then 48 cycles
     - ``bwait_hold_latency``: the latency of every line A frame from the one that reveals a loss to the next loss, measured as in ``latency`` whatever the record kind. It must not grow from frame to frame until a frame meets 48 cycles, and no later frame before the next loss may exceed 48 cycles.
   * - Replay rate
     - 0.6 per cycle
     - ``replay_rate``: ``REPLAY`` records divided by the cycles from the first to the last of them, with live traffic running. At least 100 records are needed for a measurement.
   * - Resume after the last fill
     - 16 cycles
     - ``fill_commit_latency``: cycles from the record of the last fill message at the port to the ``COMMIT`` record, and to the first hedge after it. The specification counts from the fill message passing the speculation controller, which is not visible at the ports. Both the fill record and the ``COMMIT`` record leave through the same pipeline, so their distance stands for the flip delay, and the hedge leaves the gate directly.
   * - Hedge suppression with line B
     - lag + 32 cycles
     - ``lineb_loss`` and ``lineb_lag_sweep``: for every gap in the good line A frames, from the first beat of the line A frame beyond the missing range (the gap cannot be seen earlier) to the cycle the record of the last missing message, delivered by line B, is taken at the port (hedging of untouched symbols resumes with that message). Both ends lie outside the block, so the figure is an upper bound. The worst gap counts. In ``make test-top`` the worst was 366 cycles at a lag of 338 (limit 370) in ``lineb_loss``, and 129, 279 and 419 cycles at lags of 100, 250 and 390 in ``lineb_lag_sweep``.
   * - Gap lifetime
     - ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles
     - ``timeout_retry``: from the first request valid at the port to the ``COMMIT`` or ``LOST`` record that ends the gap, taken at the record port, less the cycles its requests waited on ``m_gap_tready``. The smallest margin counts. In ``make test-top`` it was 26 cycles under the limit of 6,064.
   * - Walk finish
     - 2n + 40 cycles
     - The five tests from ``spc_table_write_drain`` to ``walk_finish_after_stall``: a symbol has caught up at a good ``VERDICT`` when the ``REPLAY`` record of its last message below the frame went out before the ``VERDICT`` record with no ``SYM_COMMIT`` of the symbol between them. Its next ``SYM_COMMIT`` must follow within twice the kept count plus 40 cycles. Cycles with ``m_rec_tready`` low, the 40 cycles after each run of them and one cycle per table write completed meanwhile are not counted, and a window with a bad ``VERDICT``, ``LOST`` or ``SESSION`` record is left out.
   * - B-wait expiry
     - ``BWAIT`` + 64 cycles
     - ``walk_then_new_gap``: from the first beat of the line A frame that reveals a loss on both lines to the first request for it. The 64 cycles cover the header and the path to the request port. In ``make test-top`` the request came 505 cycles after that beat (limit 534).

Load tests
==========

The load tests drive the block with traffic that keeps some symbols busy, builds long chains, fills the line FIFOs or makes gap requests compete. They are listed in ``TOP_TESTS_LOAD`` of ``dv/tests.mk`` and run with the rest of ``make test-top``. Every one of them also checks the three invariants and the registers at the end.

Venue knobs
-----------

The venue generator has five knobs for these tests. Each is off by default, so the other tests keep their stimulus bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Knob
     - Effect
   * - ``hot_symbols``
     - Symbols 0 to ``hot_symbols`` - 1 form a hot set. Zero keeps the built-in pick of 30% of messages on four symbols.
   * - ``hot_share_ppm``
     - Share of messages that go to the hot set. The other messages are spread over the remaining symbols, so a share of zero leaves the hot set silent.
   * - ``mute_symbol``
     - Symbol index plus one that gets no message, zero for none.
   * - ``min_msgs``
     - Smallest message count of a frame that is not a heartbeat.
   * - ``side_only``
     - Every message is a bid or ask in the 32-byte ``0x55`` encoding.

The traffic knobs can be changed while traffic runs, and take effect from the next frame built. The tests use this to keep a symbol out of one frame or out of the traffic after some point.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``random_skew``
     - 40
     - Lines A and B, 256 symbols, four hot symbols taking 60% of the messages, 4 to 24 messages per frame, line B lagging 200 cycles, 1% loss per line and 1% on both lines, 600 frames. Agent in mix mode with delays of 100 to 1,500 cycles, ``REQ_TIMEOUT`` 6,000 and ``RETRY_LIMIT`` 2, ``m_gap_tready`` high 90% of cycles. FIFO overflow is not allowed and the strict lost check is on. The hot set must carry at least half of the final message records, and ``COMMIT`` and ``REPLAY`` records are required.
   * - ``replay_rate_one_chain``
     - 41
     - Line A only at full rate, frames of 40 messages in the 32-byte encoding, eight symbols with symbol 0 taking half of the messages. The lost frame 10 carries symbol 0 only, and the gap stays open until symbol 0 has 2,100 post-gap messages. Symbol 0 then leaves the traffic and the fill is sent, so its walk is the only one and runs while the other seven symbols keep the line full. The replay rate is measured as in ``replay_rate`` and at least 2,000 ``REPLAY`` records are required.
   * - ``busy_symbol_walk``
     - 42
     - Line A only at full rate, 20 to 40 messages per frame, symbol 0 taking half of them, band zero. Frame 10 is lost and answered after 1,500 cycles, so symbol 0 walks while every frame brings it new messages. The first good ``VERDICT`` record after the ``COMMIT`` record whose frame symbol 0 has caught up with (the ``REPLAY`` record of its last message below the frame came first) starts the walk-finish bound of the interface specification (section Walk finish), and the ``SYM_COMMIT`` record of symbol 0 must follow within it and before the traffic ends. The hedge of symbol 0 is then checked as in ``pending_hedge_load``, counted from its ``SYM_COMMIT`` record.
   * - ``bwait_hold_min_frames``
     - 43
     - Line A only at full rate in frames of one message or none (20% heartbeats), no 802.1Q tags, line B idle, ``BWAIT`` 1,024 (its largest value). Frame 10 is lost, so the gap holds line A for the whole B-wait. ``FIFO_OVF`` must read zero on every line, the request must come between ``BWAIT`` and ``BWAIT`` + 64 cycles after the first beat of the frame that reveals the gap, and every message must commit once and in order.
   * - ``split_gap_lower_silent``
     - 44
     - Line A only, frames 10 to 12 lost, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 3, ``m_gap_tready`` high 70% of cycles. The agent answers the first request with its middle third after 700 cycles, so the gap splits, answers the upper part when it is requested again and never answers the lower part. One ``LOST`` record for exactly the lower part is required. Both parts must close or be declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of the acceptance of the gap's first request. The upper part is taken as closed when ``STATUS`` (open gaps, polled over APB) falls, because its fill produces no record while the lower part is open. The upper part must continue the gap's attempt numbers, and every retry must be accepted between ``REQ_TIMEOUT`` and ``REQ_TIMEOUT`` + 5 x (K + 2) cycles after the acceptance of the attempt before it, as the interface specification states (section Gap requests), with K the longest stall of ``m_gap_tready`` in the run.
   * - ``pending_hedge_load``
     - 45
     - Line A only at full rate, 20 to 40 messages per frame, eight symbols, band zero. Symbol 7 is kept out of the lost frame 10, gets three or more post-gap messages, and then no message until the end. The fill is sent 3,000 cycles after the request, so the other symbols walk long chains under full-rate traffic while the gate of symbol 7 opens at the flip. The model's hedge rule runs over the final records of symbol 7 below the gap, which must give the hedges seen before the gap, and then over its last value. The first hedge of symbol 7 after the gap must be the predicted one, within 16 x N + 4,096 cycles (interface specification, section Pending decisions, with N taken as the symbol count) of the later of the ``COMMIT`` record and the last fill record.

Operation tests
===============

The operation tests cover the corruption campaign, table loading under traffic, resets, APB accesses in reset, record backpressure, the tick range and the statistics counters. They are listed in ``TOP_TESTS_OPERATION`` of ``dv/tests.mk`` and run with the rest of ``make test-top``. Every invariant and end-of-run check above applies to them as well.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``corruption_campaign``
     - 40
     - Use case 4 acceptance. Lines A and B, line B lagging 100 cycles, 1% loss per line and 6% of the frames corrupted per line, drawn from every corruption kind of the venue (table below), 800 frames. Every 60th frame from frame 30 on is dropped or corrupted on both lines, so real gaps are requested and answered after 200 to 600 cycles. At most every other recovery answer has its first frame corrupted, drawn from the same kinds, so a retry always gets a clean copy (``REQ_TIMEOUT`` 4,000, ``RETRY_LIMIT`` 3, ``BWAIT`` 300). The campaign ends with 40 frames on line B alone and 40 on line A alone. Checks: no FIFO overflow, no ``LOST`` record, ``LATE_FILLS`` and ``NO_ENTRY`` zero, every kind reached line A or B, at least four corrupted recovery answers, ``s_r_tready`` never low for more than 2,048 cycles while a beat is offered, no gap request inside the frames sent on one line alone, and the counters below.
   * - ``undo_after_scan_pop``
     - 41
     - The second case of the protocol models document (section Test cases from the counterexamples). Symbols X and Y, line A only, full rate. Gap G1 (a Y frame) and gap G2 (an X frame) are dropped with 4, 8, 14, 20 or 28 X frames between them and Y frames after G2. The agent answers G2 first and G1 300 cycles later. The second line A frame after the last beat of the G1 answer carries up to 48 X messages and has a bad FCS, so it is forwarded cut-through while the scan works through X's logged rows, and it must end with a bad ``VERDICT``. Its range is requested and filled from the recovery stream. Five runs with reset between them, because the point where the scan pops the saved tail is not visible at the ports. Each run also needs a ``COMMIT`` record and a third gap request.
   * - ``locators_under_traffic``
     - 42
     - DR-16. 4,096 symbols, line A only at full rate, up to 16 messages per frame, every counter exact, bands left at zero to save 4,096 table writes, watchdog at 2,000,000 cycles. The venue's placement (two-choice with relocation and the stash) is checked against the candidate sets of the specification, and the 4,096 locator writes are held back from the configuration. Traffic starts with unknown locators only. The locators are then written in batches of 256 under traffic, and a batch gets messages 128 cycles after its last write. Once all are loaded, 256 moves (first the four hot symbols, then random locators into a free way of their other set or a free stash entry, each written at its new place before its old place is cleared) and 64 rewrites of live entries run under traffic. The non-hot messages visit the symbols in turn, timestamps move by at most 3 ns a message so that no symbol is quiet for 2^30 ticks, and the run goes on until every one of the 4,096 symbols has a final record, for at most 80,000 cycles.
   * - ``reset_first_cycle``
     - 43
     - Lines A and B with 1% loss and the agent answering, then ``rst_n`` alone in mid-traffic, asserted at a recovery frame boundary. From the release on, both lines present a beat every cycle, the recovery stream holds a beat valid, and ``m_rec_tready`` and ``m_gap_tready`` are high. In the first cycles out of reset ``BWAIT`` and ``REQ_TIMEOUT`` are written, ``ID`` is read and one locator is written through ``LOC_CMD``. Checks: no transfer on any port until 4,096 cycles after the release and ``pready`` never high while ``rst_n`` is low, both register writes read back, ``STATUS`` shows the sweep running and the table write pending, the sweep ends no earlier than 4,096 cycles after the release, the recovery beat is taken within 64 cycles of the sweep's end with ``ENABLE`` clear, the table write is done, and every counter of the three lines reads zero. A second run of 150 frames on a fresh venue then gets every check, and the symbol whose locator was written in the first cycles must have records.
   * - ``backpressure_replay``
     - 44
     - Line A only, 8 symbols, up to 16 messages per frame, 400 frames, frames 70, 130 and so on every 60 dropped, frames 40, 100 and so on every 60 with a bad FCS on line A, and requests answered after 1,500 cycles. Once ``REPLAY`` records flow, ``m_rec_tready`` is held low for 200 to 2,000 cycles and then toggled at random for 100 to 500 cycles, and high 70% of cycles between spells. A bad frame that waits in the FIFO through a spell, or arrives while a gap is open, is discarded whole before any of its messages is sent. Every other spell therefore starts inside a line A frame that the testbench gives a bad FCS, once the record of one of its messages has been taken with ``m_rec_tready`` held high. That frame is armed only once ``STATUS`` reads no gap active, requests made while it is sought are answered after 300 cycles, and up to eight frames are tried. FIFO overflow is allowed and the strict lost check is off. At least three spells must fall while replay is running. A ``CORRECTION`` record is required, and at least one bad ``VERDICT`` must follow a ``PROVISIONAL`` record of its frame with ``m_rec_tready`` low for 200 cycles in a row between them, and be followed by a ``CORRECTION`` record. Counters below.
   * - ``apb_in_reset``
     - 46
     - Line A only, 8 symbols. After the configuration ``BWAIT`` is written, then ``rst_n`` is asserted and writes of ``BWAIT`` and ``TS_SHIFT`` and a read of ``ID`` are attempted, each with ``penable`` held for 8 to 16 cycles and then abandoned before the release, as a master reset with the block would. ``pready`` must read low in every one of those cycles. After the sweep both registers must read their reset values, and a run of 30 frames then gets every check.
   * - ``tick_wrap``
     - 47
     - Line A only, four symbols, ``TS_SHIFT`` 2, decay constant 0.5 s, timestamps moving by at most 3 ns a message. After every symbol has a valid tick, the timestamp jumps by 2^32 + 2^20 ticks, and symbols 0 and 1 get one frame each. The timestamp then jumps by 2^30 - 2^21 ticks and symbol 1 gets one frame, while symbols 2 and 3 carry the rest and symbol 0 stays quiet. The model's last tick must show symbol 0 waking 2^32 + 2^20 ticks (plus at most 2^12) after its last one and symbol 1 waking at least 2^30 - 2^21 and less than 2^30 ticks after its last one. Hedges are exact. Every fair value is checked against the model, which takes ``dt`` modulo 2^64 on 64-bit ticks, so the symbols woken after more than 2^32 ticks get full decay.

Use case 3 acceptance is ``give_up_cleanly`` above. Its invariants fail any hedge of a stale symbol (from its ``LOST`` or ``SESSION`` record to its ``RESTORE``) and any hedge during a gap, any record of a late fill (a second record for a final sequence number or a record inside a ``LOST`` interval), and it requires ``LATE_FILLS`` to equal the late answer's frames. The gate windows carry the skew allowance described under `Limits of the checks`_.

The three cases of the protocol models document (section Test cases from the counterexamples) are run by ``snapshot_before_loss``, ``undo_after_scan_pop`` and ``fill_below_snapshot``. In ``fill_below_snapshot`` the scan reaching two skipped rows of one symbol in consecutive cycles is not visible at the ports, so the test checks the outcome only.

Venue knobs of the operation tests
----------------------------------

These knobs are off by default and can be changed while traffic runs.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Knob
     - Effect
   * - ``symbol_walk``
     - Messages outside the four built-in hot symbols visit the symbols in turn.
   * - ``live_symbols``
     - Only symbols 0 to ``live_symbols`` - 1 get messages, zero for all.
   * - ``round_robin``
     - Messages go to the live symbols in turn, starting where the last message built under the knob left off.
   * - ``calm_time``
     - The timestamp moves by 0 to 3 ns a message, with none of the long idle steps.
   * - ``time_jump``
     - Added once to the timestamp of the next message built.
   * - ``long_idle``
     - The idle steps, 2% of the timestamp steps, reach 2^33 ns instead of 2^22 ns. Only the ``accuracy_long_idle`` run of ``make accuracy`` sets it, because it has no replay.
   * - ``resume``
     - After the lines have paused at a frame limit, the next frame starts at the next cycle driven instead of at its place in the old schedule.

A directed frame can also be given to one symbol, so that every message of that source frame is for it.

Corruption kinds
----------------

The venue draws these kinds at random when ``corrupt_mask`` has a bit above kind 8. With no such bit it draws from kinds 0 to 8 as before, so the stimulus of the other tests is unchanged. The counter is the first failing check of the drop rules of the interface specification (section Drop rules).

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Kind
     - Corruption
     - Counter
   * - 0
     - bad FCS flag
     - ``BAD_FCS``
   * - 1
     - one bit flipped anywhere in the frame, bad FCS flag
     - ``BAD_FCS``, ``IP_HDR``, ``IP_CSUM``, ``UDP_LEN`` or ``GROUP_MISS``, by the bit
   * - 2
     - cut short after the UDP header
     - ``TRUNC``
   * - 3, 9, 10, 11, 12
     - IPv4 protocol, ethertype, IPv4 version, IHL, fragment flag or offset (checksum kept right)
     - ``IP_HDR``
   * - 4
     - IPv4 checksum
     - ``IP_CSUM``
   * - 5, 13
     - UDP length off, or UDP payload shorter than ``HDR_LEN`` with consistent lengths
     - ``UDP_LEN``
   * - 6
     - a message length past the payload (a heartbeat gets a count of one instead)
     - ``OVERRUN``, or ``COUNT`` for a heartbeat
   * - 7
     - header count off by one
     - ``COUNT``
   * - 8
     - destination port missing the group filter
     - ``GROUP_MISS`` on lines A and B, none on the recovery stream (not filtered)
   * - 14
     - padded past 1,522 bytes
     - ``TRUNC``
   * - 16
     - sequence and count fields rewritten, bad FCS flag
     - ``BAD_FCS``

Counters of the operation tests
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Counter
     - Expected value
   * - line ``BAD_FCS`` to ``COUNT``, per line (``corruption_campaign``)
     - the model's verdicts of the frames seen (end-of-run check), and also the corruptions injected on that line: exact where every kind that can reach the counter has only that counter, otherwise between the kinds that can only reach it and those that can reach it too. The drop counters of a line sum to the corrupted frames injected on it.
   * - line ``UNKNOWN_TYPE``, ``UNKNOWN_LOC`` (``corruption_campaign``)
     - at most those of the good frames of that line plus the header counts of its bad frames
   * - line ``DUPLICATE`` (``corruption_campaign``)
     - at most the frames seen on that line
   * - line ``RETIRED``, ``DROPPED`` (``corruption_campaign``)
     - zero
   * - ``MESSAGES`` summed over the three lines (``corruption_campaign``)
     - at least the sequence numbers delivered, at most the messages of every good frame plus the header counts of the bad ones
   * - ``GAPS`` (``backpressure_replay``)
     - the first requests, because with line B idle every gap is requested
   * - ``REPLAYED`` (``backpressure_replay``)
     - at most the ``REPLAY`` plus ``COMMITTED`` records, because the scan's messages leave as ``COMMITTED`` records
   * - ``SUPPRESSED`` (``backpressure_replay``)
     - at most the message records plus one decision per symbol at every ``COMMIT``, ``SYM_COMMIT`` or ``LOST`` record
   * - ``LATE_FILLS`` (``corruption_campaign``, ``backpressure_replay``)
     - zero without a ``LOST`` record, otherwise at most the good recovery frames

``RECORDS``, ``HEDGES``, ``REQUESTS``, ``RETRIES``, ``LOST``, ``CORRECTIONS``, ``FLIPS``, ``WALKS``, ``WINDOW``, ``SESSIONS`` and ``LATE_SNAPS`` are compared by the end-of-run check of every test.

Readings of the operation tests
-------------------------------

* Line beats presented while ``ENABLE`` is clear after the sweep are not counted, as the recovery stream's are not.
* An APB access attempted while ``rst_n`` is low is never completed, and a master that drops it before the release leaves every register at its reset value.
* A table write issued during the sweep completes on the APB at once, sets ``STATUS`` bit 6, and takes effect after the sweep, so the sweep does not clear it.

Not run
-------

A locator rewritten to another symbol while lookups of that same locator are in flight is not run. The specification defines the outcome by the lookup's issue time, which is not visible at the ports, and the model resolves every message of a frame when the frame ends, so it cannot follow a changeover inside a frame. The moves and rewrites above keep the symbol, so their outcome does not depend on that time.

In ``undo_after_scan_pop`` the pop of the saved tail before the bad verdict is inside the block. The test sweeps the scan length and checks the outcome of every run, but it cannot show which runs reached the pop.

Review tests
============

These tests cover rows of the design review document. They are listed in ``TOP_TESTS_REVIEW`` of ``dv/tests.mk`` and run in the default build with the rest of ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``dr42_snapshot_last_number``
     - 60
     - DR-42. Line A only, eight symbols, ``BWAIT`` 150, ``REQ_TIMEOUT`` 2,000, ``RETRY_LIMIT`` 1, the first loss never answered. After the ``LOST`` record the lines pause and symbols 0 to 6 are restored as of the last delivered number. With no gap open, symbol 7 is restored as of 2^64 - 1, which the third late rule does not reject (interface specification, section Snapshots). ``LATE_SNAPS`` must not move, and eight ``RESTORE`` records are required, symbol 7's as of 2^64 - 1. Traffic then resumes up to 400 frames with the agent answering. Symbol 7 must receive messages and have no record for them, and the other symbols must keep committing.
   * - ``bwait_hold_latency``
     - 61
     - DR-11. Lines A and B, 16 symbols, line A at full rate with up to 16 messages per frame, every message known, no heartbeats, line B lagging 300 cycles, default ``BWAIT`` (470). Frames 20, 60, 100, 140 and 180 are sent on line B only, so each loss holds line A in B-wait until line B fills it. No gap request may go out. For every loss, from the line A frame that reveals it to the next loss, the latency of each frame's first message is measured as in ``latency``, whatever the record kind. It must not grow from frame to frame until a frame meets 48 cycles, and every frame after that one must meet 48 cycles, as the interface specification states (section Latency). Each hold must hold at least two frames.
   * - ``locator_full_load``
     - 62
     - DR-16. 4,096 symbols, line A only at full rate, up to 16 messages per frame, 0.5% unknown locators, every counter exact, bands zero, watchdog at 2,000,000 cycles. The venue's placement (load 1.0, two-choice with relocation and the stash) is written before traffic and checked against the candidate sets. Under traffic, the free stash entries are filled by moves of random locators, relocations (into a free way of the other set or a free stash entry) bring the moves to 512, the stash is filled again, and every stash entry and 64 random entries are rewritten. Every move writes the new place before it clears the old one. After the last write the stash must be full and every locator inside its candidate places, and every one of the 4,096 symbols must have a final record taken after the last table write, within 120,000 cycles.

Hedge gate and gap-table tests
==============================

These tests cover the pending decisions and values of the hedge gate, ``CTRL.INIT_STALE``, the gap table and the window limit. They are listed in ``TOP_TESTS_GATE``, ``TOP_TESTS_GAPS`` and ``TOP_TESTS_SPLIT`` of ``dv/tests.mk`` and run in the default build with the rest of ``make test-top``. ``init_stale_after_sweep`` also runs in the ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds, every gap-table test runs in the ``SFH_NO_SPEC`` build, and every gap-table test but ``unknown_in_bad_cut`` and ``fill_straddle_lineb`` runs in the ``SFH_NO_LINEB`` build. The two split tests of ``TOP_TESTS_SPLIT`` run in all three builds.

Venue knobs
-----------

Three more knobs serve these tests. Each is off by default.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Knob
     - Effect
   * - ``empty_ppm``
     - Share of messages built with an empty body, of unknown type.
   * - ``mark_frame``
     - Source frame index plus one whose first message is of unknown type and whose second has an unknown locator, zero for none.
   * - ``no_ifg``
     - The next frame starts in the cycle after the last beat of the previous one, with no interframe gap.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``hedge_restore_voided``
     - 80
     - DR-74. Eight symbols, line A only, session starting at 100, 1 to 4 messages per frame, band zero, 200 frames. Frame 21 is dropped and never answered (``BWAIT`` 20, ``REQ_TIMEOUT`` 400, ``RETRY_LIMIT`` 0). 300 cycles after the ``LOST`` record, while the feed goes on, all eight symbols are restored as of ``EXPECTED`` less one in snapshot frames of three records. A ``SPECULATIVE`` record voided by the ``LOST`` record and eight ``RESTORE`` records are required, and every hedge after the ``LOST`` record must carry its symbol's restored value or a committed value above its restore point.
   * - ``hedge_fill_at_commit``
     - 2
     - DR-74. Four symbols, line A only, band zero, ``BWAIT`` 20, 120 frames. Frames 30 and 33 are dropped. The agent in script mode leaves the first gap unanswered and answers the second with one span frame that covers both gaps and the messages between them. For every symbol with a message in the second gap and ``SPECULATIVE`` records after it before the ``COMMIT`` record, no hedge after the first request may be taken more than 24 cycles before the later of two records: the last record that commits the fill and those messages, and the symbol's first ``SYM_COMMIT`` after the ``COMMIT`` record. Each such hedge must carry the committed value of a sequence number at or above the symbol's last ``SPECULATIVE`` record. At least one symbol must have a ``SPECULATIVE`` value replaced after the fill.
   * - ``hedge_flip_after_scan``
     - 82
     - DR-75. Eight symbols, line A only, session starting at 1,000, 1 to 3 messages per frame, band zero, 65 frames. Frames 10 and 40 are dropped (``REQ_TIMEOUT`` 20,000, ``RETRY_LIMIT`` 2). After the feed has ended, the first gap is answered 4,500 cycles after its request and the second 6,000 cycles after its request, so the scan's ``COMMITTED`` records of a speculative symbol leave after its newer ``SPECULATIVE`` records and the second fill flips it. For every symbol in neither gap that reaches this case, each hedge from 24 cycles before the ``COMMIT`` record on must carry the committed value of the symbol's last message below the ``COMMIT`` record's sequence number or of a later one. At least one symbol must reach the case, and every clean symbol must end with its last hedge at its committed value.
   * - ``init_stale_after_sweep``
     - 83
     - DR-77. Eight symbols, line A only, session starting at 1,000, four messages per frame, band zero, 80 frames. After the sweep ``CTRL`` is written with ``INIT_STALE`` and ``ENABLE`` and must read back as written. After 40 frames symbols 0 to 2 are restored as of ``EXPECTED`` less one. No record other than ``VERDICT`` may come for a symbol before its ``RESTORE`` record, and no hedge may be taken more than 24 cycles before it. A ``VERDICT`` record is required, and the three restored symbols must have records after the snapshot.
   * - ``fill_out_of_order``
     - 1
     - DR-76. 12 symbols, line A only, session starting at 700, 2 to 4 messages per frame, 200 frames. Frames 30 to 79 are dropped (``BWAIT`` 20, ``REQ_TIMEOUT`` 2,500, ``RETRY_LIMIT`` 2) and the agent answers in shuffle mode after 200 cycles. The loss must be one range of at least 100 messages and the first request must ask for exactly that range. A good one-message recovery frame is required for every number of it, with at least one out of order. No ``LOST`` record may go out, and ``NO_ENTRY`` and recovery ``DROPPED`` must read zero.
   * - ``fill_straddle_delivered``
     - 1
     - DR-76. The session, loss and registers of ``fill_out_of_order``, but the agent in straddle mode answers every request with recovery frames of 2 to 6 consecutive messages from random starts, clipped to the requested range, in random order, until every message has been sent once. At least one frame must straddle delivered messages. No ``LOST`` record may go out, a ``COMMIT`` record past the gap's end must follow the first request within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles, and the recovery ``DUPLICATE`` and ``DROPPED`` counters and ``NO_ENTRY`` must equal a per-frame tally (a frame is a duplicate only when all its messages were delivered before).
   * - ``fill_straddle_lineb``
     - 1
     - DR-76. As ``fill_straddle_delivered``, with the answer frames sent on line B. Not in the ``SFH_NO_LINEB`` list.
   * - ``split_gap_below_open_gaps``
     - 96
     - Eight symbols, line A only, two messages per frame, no heartbeats, no unknown messages and no condition misses, 80 frames. Frames 10 to 12, 16 to 18 and 22 to 24 are dropped (``BWAIT`` 100, ``REQ_TIMEOUT`` 20,000, ``RETRY_LIMIT`` 2), and the agent answers nothing until the test has the three first requests, which must name entries 0, 1 and 2 in sequence order. The middle third of the lowest gap is then sent in one recovery frame, and ``STATUS`` must show four open entries within 20,000 cycles. One recovery frame from the start of the upper third to the end of the second gap follows, which covers the upper part, the delivered numbers between them and the second gap, and ``STATUS`` must then show two open entries within the same time. The lower third and the third gap are sent last, and later requests are answered whole. The bound checker of ``sfh_arb`` requires the keep intervals of the spanning frame in sequence order. Every number of the three losses must have a final record, exactly three requests and no retry, no ``LOST`` record, ``GAPS`` three, and recovery ``DUPLICATE`` and ``DROPPED`` and ``NO_ENTRY`` zero.
   * - ``split_gap_between_open_gaps``
     - 97
     - As ``split_gap_below_open_gaps``, with the second gap (entry 1) split between the open gaps in entries 0 and 2, and the spanning frame running from its upper third to the end of the third gap. The lowest gap is sent whole with the lower third.
   * - ``session_start_high``
     - 81
     - DR-80. 16 symbols, line A only, session starting at 435,245, no heartbeats, no idle cycles and ``no_ifg`` set, 40 frames, exact counters and hedges. The first two line A frames must be good and back to back. No gap request may go out, and line A ``DROPPED``, ``GAPS`` and ``SUPPRESSED`` must read zero.
   * - ``window_trigger_frame``
     - 82
     - DR-81. 16 symbols, line A only, session starting at 1,000. The first frame holds 30 messages, and the second (1,030 to 1,034) is dropped and never answered (``REQ_TIMEOUT`` 4,000,000, ``RETRY_LIMIT`` 0). Then frames of 1 to 700 messages with ``empty_ppm`` at 90% go out one at a time, 800 cycles apart, until the venue passes 10,000, so the window limit is reached and ``WINDOW`` must read one. A good line A frame must start at or below 1,030 + 8,192 and end above it. The only ``LOST`` record must be for 1,030 + 5, every gap request must be for 1,030, and line A ``DROPPED`` must read zero.
   * - ``window_jump_no_gap``
     - 86
     - DR-83. Six symbols, line A only, session starting at 51,484, 90% empty messages and every other message known, ``BWAIT`` 30, ``REQ_TIMEOUT`` 4,000, ``RETRY_LIMIT`` 1, every request answered whole after 200 to 800 cycles. 300 messages go out in frames of up to five, 40 cycles apart, and after 500 idle cycles ``EXPECTED`` and ``COMMIT`` must read the session start plus 300 with no gap open. The next 9,028 messages are dropped on both lines. Line A goes on with four frames of ten messages 60 cycles apart, then frames of up to 40 every 1,500 cycles until 10,400 past the session start. ``EXPECTED`` must then read that end, line A ``DROPPED`` must read zero and line A ``MESSAGES`` the messages of its good frames, and at least 30 good line A frames must follow the loss. Each of their messages must have a final record where the model gives one, or lie in a ``LOST`` interval. Every number of the loss must lie in a ``LOST`` interval or a good recovery frame. Because every request is answered whole, a ``LOST`` record over the loss can only come from the window limit, so ``WINDOW`` must read one when there is such a record and zero otherwise.
   * - ``window_gap_past_oldest``
     - 87
     - DR-84. Ten symbols, line A only, session starting at 68,800, 70% empty messages and every other message known, ``BWAIT`` 1,000, ``REQ_TIMEOUT`` 4,000,000, ``RETRY_LIMIT`` 0. Frames of up to five messages 40 cycles apart reach 39 past the start. Gap 1 (40 to 44) is dropped on both lines and its request is never answered. Line A goes on to 8,139 in frames of up to 700 messages, 800 cycles apart, gap 2 (8,140 to 8,339) is dropped, and frame F (8,340 to 8,379) follows 200 cycles later and ends past ``C + 8192``. The upper half of gap 2 comes on the recovery stream 150 cycles after F in frames of up to 100 messages, and gap 1 comes 700 cycles after F. From 1,600 cycles after F line A sends 200 more messages in frames of up to five, and the request for the rest of gap 2 is answered whole after 300 cycles. The first request must be for gap 1, and F and the 100 recovery messages of the upper half must have reached the ports. ``COMMIT`` must equal ``EXPECTED`` at the end, every ``LOST`` record must lie inside gap 1, and ``WINDOW`` must equal the number of ``LOST`` records, because no gap can time out. The bound checker of ``sfh_spc`` stops the run at any row written over one that a gap, the scan or a walk still needs.
   * - ``window_fill_in_flight``
     - 88
     - DR-85. Ten symbols, line A only, session starting at 42,370, 70% empty messages except in gap 1, ``BWAIT`` 30, ``REQ_TIMEOUT`` 4,000,000, ``RETRY_LIMIT`` 0. Frames of up to five messages 40 cycles apart reach 39 past the start, and gap 1 (40 to 59) is requested and not answered while line A goes on to 8,139 in frames of up to 700 messages, 800 cycles apart. The recovery stream then carries gap 1 in one frame, line A loses 8,140 to 8,339 and sends frame F (8,340 to 8,379), whose last beat follows the fill's last beat by a number of cycles drawn from the seed (0 to at most 60), and line A goes on to 8,739 in frames of 40 messages from 3,000 cycles after the fill. Later requests are answered in full. ``EXPECTED`` and ``COMMIT`` must read the start plus 8,140 and plus 40 before the fill and plus 8,740 at the end, with exactly one request before the fill and no ``LOST`` record. F's range must be requested again and all its messages filled, line A ``DROPPED`` must equal the line A frames whose whole range was requested later, and every ``COMMITTED`` and ``REPLAY`` record must carry a message that the model commits, with the model's symbol and value.
   * - ``window_fill_on_lineb``
     - 89
     - DR-85. The input of ``window_fill_in_flight`` with the fill of gap 1 on line B and F on line A, F's last beat 5 to 55 cycles after the fill's, drawn from the seed. The test records when F is decided against the dispatch of the fill and the cycle its end is taken. Not in the ``SFH_NO_LINEB`` and ``SFH_NO_SPEC`` lists.
   * - ``window_frame_on_lineb``
     - 90
     - DR-85. As ``window_fill_on_lineb`` with the fill on the recovery stream and F on line B. Not in the ``SFH_NO_LINEB`` and ``SFH_NO_SPEC`` lists.
   * - ``window_fill_records_held``
     - 91
     - DR-85. As ``window_fill_in_flight``, with a backlog of 80 post-gap messages before the loss whose records wait on a record stream at 2% until 200 cycles after F is decided, so the fill is still on its way over a wide range of offsets (0 to 400). Not in the ``SFH_NO_SPEC`` list.
   * - ``window_fill_records_slow``
     - 92
     - DR-85. As ``window_fill_in_flight`` with a loss of 400 ahead of F and the record stream at 2% from the release of the fill until 2,000 cycles after F is decided, so the walks, or without speculation the scan, hold the window base near gap 1 while line A goes on.
   * - ``window_lost_ahead``
     - 93
     - DR-85. Gap 1 runs out of retries while line A waits past the loss, and F's last beat comes up to 12 cycles after the retry times out, so gap 1 is lost before F is decided. F is over the window limit of the commit point at gap 1 and fits once gap 1 is lost, so it must be delivered.
   * - ``window_restore_ahead``
     - 94
     - DR-85. Gap 1 is lost and every symbol stale, then line A runs past the replay buffer. A restore of four symbols as of 8,000 below ``expected`` goes ahead of F, which ends 405 past ``expected`` and 2 to 26 cycles after the snapshot frame, so F is decided before the restore is taken or a few cycles after it.
   * - ``window_ignored_snapshot_ahead``
     - 95
     - DR-85. As ``window_restore_ahead`` with no symbol stale, so the snapshot's records are ignored. F waits for them and then fits the window at the commit point.
   * - ``window_snapshot_band``
     - 98
     - Ten symbols, line A only, ``CTRL.INIT_STALE`` set and ``HEDGE_EN`` clear, session starting at S = 77,676, ``BWAIT`` 1,000, ``REQ_TIMEOUT`` 4,000,000, ``RETRY_LIMIT`` 0, every request answered whole 20,000 cycles after its acceptance. Line A sends S to g - 1 (g = S + 9,000) in frames of up to 700 messages, 400 cycles apart, 90% of them empty, except that S + 800 to S + 1,099 are book and trade messages of symbol 0 (X) on the even numbers and symbol 1 (Y) on the odd ones, in frames of up to 36 messages (venue knobs ``round_robin`` and ``live_symbols``). It then loses g to g + 149 (empty messages) and sends F (g + 150 to g + 189). ``m_rec_tready`` is low from 10 cycles after F's last beat, and a snapshot of X as of S + 850 starts 20 cycles after it. The test then follows one of two outcomes, told apart by the gap-request stream and ``WINDOW``. If G is requested, ``m_rec_tready`` is high for 10 cycles from the acceptance, 10 cycles after it falls again a snapshot of Y as of S + 810 starts with the fill of g to g + 39 right behind it, and ``m_rec_tready`` stays low for 400 cycles and is then high one cycle in four to the end. The case then requires both ``RESTORE`` records, line A ``DROPPED`` reading one (F) and ``EXPECTED`` reading g + 150 as Y's snapshot arrives, so Y's ``N + 8193`` lies below ``expected`` while rule 3 lets it restore (the model takes ``H`` at g through ``sfh_model_passed_on``), recovery ``DROPPED`` at most one, every message of Y above its snapshot with a final record of the model's value, and no ``LOST`` record. If instead G is declared lost at the end of B-wait, the test takes the records up to the ``LOST`` record, expects it within 40,000 cycles of ``WINDOW`` reading 1, sends Y's snapshot and the fill as above, and requires every message of X from its snapshot up to the model's last one below g to have gone out ahead of the ``LOST`` record, one ``LOST`` record for G, no request, Y not restored, ``LATE_SNAPS``, ``LATE_FILLS`` and recovery ``DROPPED`` one and line A ``DROPPED`` zero. After the answer, line A sends 100 more messages. In ``TOP_TESTS_RESTORE_HOLD``, run in all three builds. The design takes the second outcome (DR-87), with the ``LOST`` record about 8,100 cycles after ``WINDOW`` reads 1.
   * - ``window_snapshot_band_real``
     - 98
     - DR-86. As ``window_snapshot_band`` with X's snapshot as of S + 886, so that X's scan stops between G's end and F's end minus 8,192 when B-wait ends. G is requested, F is dropped under the scan and Y's snapshot falls in the band below ``expected``. The checks are those of the first outcome. In ``TOP_TESTS_RESTORE_HOLD``, run in all three builds.
   * - ``window_near_top``
     - 83
     - DR-82. 16 symbols, line A only, session starting at 2^64 - 1,001, four messages per frame, 250 frames, so the venue ends at 2^64 - 1. The lines pause 300 cycles after the first frame. Frame 2 is dropped and answered whole after 300 cycles. The first request must be for the four messages of frame 2, and no ``LOST`` record may go out.
   * - ``gap_sink_never_ready``
     - 84
     - DR-78. Eight symbols, line A only, frame 10 dropped, ``m_gap_tready`` never high, ``BWAIT`` 20, ``REQ_TIMEOUT`` 500, ``RETRY_LIMIT`` 1, 80 frames. The first request must be offered within ``BWAIT`` + 64 cycles of the first beat of the frame that reveals the loss. The ``LOST`` record must name exactly the loss and follow the first cycle the request was offered within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles, and no request may be accepted.
   * - ``unknown_in_bad_cut``
     - 85
     - DR-79. 16 symbols, lines A and B, line B lagging 150 cycles, no heartbeats and no random unknown messages, at least four messages per frame, 40 frames. ``mark_frame`` marks frame 20, which has a bad FCS on line A only. Line A's copy must end with a bad ``VERDICT`` inside its range, and line B's copy must hold one message of unknown type and one with an unknown locator. ``UNKNOWN_TYPE`` and ``UNKNOWN_LOC`` of lines A and B must equal the scoreboard's counts over the good frames of each line.

Message layout and start-up tests
=================================

These tests cover a message that ends on the last byte lane of a beat and snapshots older than the first frame of a session. They are listed in ``TOP_TESTS_EDGES`` of ``dv/tests.mk`` and run in the default build with the rest of ``make test-top``.

The knob below is off by default.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Knob
     - Effect
   * - ``lane_end_ppm``
     - Share of messages built of unknown type with a body length chosen from the frame layout, so that the message ends on lane 7 of the beat that holds the end of its prefix, or of one of the two beats after it. The next length prefix then starts at lane 0.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``message_end_last_lane``
     - 96
     - 16 symbols, line A only, 4 to 14 messages per frame with ``lane_end_ppm`` at 40%, tagged and untagged frames, 160 frames, exact counters. A monitor at the line A port walks the length prefixes of every good frame and counts the messages that end on lane 7 with another message behind them, by the number of beats from the prefix to the last byte. At least 40 are required at each distance of 0, 1 and 2 beats, and the messages one beat after their prefix must end in at least 8 different beats of a frame. A message of unknown type and a ``VERDICT`` record are required.
   * - ``snapshot_before_first_frame``
     - 97
     - Eight symbols, line A only, ``CTRL.INIT_STALE`` set, no heartbeats, exact counters. The session starts at 20,000. After 12 frames symbols 0 to 2 get a snapshot as of 100 below the session start, which lies below the restore bound, and symbols 3 to 5 one as of ``EXPECTED`` less one. Three ``RESTORE`` records are required, and ``LATE_SNAPS`` must equal the model's count. Frame 60 starts a new session at 50,000, and 500 cycles after the ``SESSION`` record the same two snapshots are sent relative to it, with the same checks. The model must have counted six late records. The block is then reset while line A is inside a frame. On a fresh venue the session starts at 3,000 and frame 8 changes it to 7,000, the first session change after the reset. The snapshots and checks follow it as before, the model must count three late records, exactly one ``SESSION`` record is required, and the run ends with the end-of-run checks.

Gap expiry tests
================

These tests cover a gap past the window that leaves B-wait while a walk or the scan holds the window base below ``C`` (interface specification, sections Gaps and Window limit and gap entries). ``window_gap_under_walk`` is listed in ``TOP_TESTS_EXPIRY`` of ``dv/tests.mk`` and runs in the default and ``SFH_NO_SPEC`` builds, whose committed records are compared by ``make test-top-equiv``. ``window_long_gap_under_walk`` is listed in ``TOP_TESTS_EXPIRY_LONG`` and runs in the default build only, because without walks its gap would be requested with a count wider than the 16-bit request field. Both need line B, so neither is in the ``SFH_NO_LINEB`` list.

Both tests fail if the block is not quiet (no gap, no walk, no open entry and no record for 2,000 cycles) by t + 40,000, with ``EXPECTED_LO``, ``COMMIT_LO``, ``STATUS`` and the last ``LOST`` record in the message. The end-of-run checks then do not run.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Test
     - Seed
     - Stimulus and checks beyond the invariants
   * - ``window_gap_under_walk``
     - 99
     - Ten symbols, ``CTRL.INIT_STALE`` set, ``HEDGE_EN`` clear, ``BWAIT`` 1,000, ``REQ_TIMEOUT`` 4,000,000, ``RETRY_LIMIT`` 0, a host that accepts every request and answers none. The session starts at S (99,280). Line A sends S to S + 999 in frames of up to five messages 40 cycles apart, two in three messages from S + 600 on for symbol X (symbol 0), and ``EXPECTED`` and ``COMMIT`` must then read S + 1,000. S + 1,000 to S + 9,599 are lost on both lines, X's messages up to S + 1,079 and nine in ten empty above, and frame F (S + 9,600 to S + 9,639, last beat at t) opens its gap past the window. ``m_rec_tready`` is low from t + 5 to t + 400, a snapshot frame as of S + 800 with one record for X follows at t + 5, and line B sends S + 1,000 to S + 1,079 in order in two frames from t + 60. ``m_rec_tready`` is low again from X's first ``REPLAY`` record to t + 1,800. B-wait can end no earlier than t + 1,006, and before then X's ``RESTORE`` record must have gone out and ``EXPECTED`` must read S + 1,080. The last ``STATUS`` read before t + 1,006 decides the rule. With walks pending the gap must be lost with no gap request. In the default build this case is required, with X's first ``REPLAY`` record before t + 1,006, walks pending in every read after it, and ``COMMIT`` at S + 1,080. With nothing pending the gap must be requested once, for S + 1,080 + 8,520, no earlier than t + 1,006 and before its ``LOST`` record. In either case the only ``LOST`` record must be S + 1,080 + 8,520, ``WINDOW`` must read one, line A ``DROPPED`` zero and ``EXPECTED`` S + 9,640 at the end.
   * - ``window_long_gap_under_walk``
     - 100
     - As ``window_gap_under_walk``, with F at S + 81,080 to S + 81,119, so S + 1,000 to S + 81,079 are lost on both lines and the gap that leaves B-wait is 80,000 long, above 65,535 + 8,192. The reach checks and the default-build rule are the same. The gap must be lost with no gap request, and the only ``LOST`` record must be S + 1,080 with its full length of 80,000. F must then be delivered, ``WINDOW`` must read one, line A ``DROPPED`` zero and ``EXPECTED`` S + 81,120 at the end.

Cover points
============

The tests above are the cover points. A test that did not reach its case fails with "the run produced no ... record" or "did not happen". The bound coverage monitors under `Coverage`_ count the same cases as bins.

Builds
======

Each build in ``TOP_BUILDS`` gets its own testbench binary, compiled with the build's define, and runs its own list: ``TOP_TESTS_default``, ``TOP_TESTS_no_spec`` and ``TOP_TESTS_no_lineb`` in ``dv/tests.mk``. A known failure of a build other than the default is listed as ``BUILD/NAME``.

The ``SFH_NO_SPEC`` build runs every test that does not require a ``SPECULATIVE``, ``REPLAY`` or ``SYM_COMMIT`` record, with the default seeds. Its scoreboard fails on any record of these three kinds and keeps every other check. The ``SFH_NO_LINEB`` build runs every test that drives only line A and the recovery stream, and its testbench fails a test that puts a beat on line B.

Every run writes its committed output to ``build/tb/BUILD/logs/NAME.committed``: per session, the final message record of every sequence number grouped by symbol in sequence order, then the ``RESTORE`` and ``LOST`` records in their order, and a closing line. After the builds have run, ``make test-top`` runs ``test-top-equiv``, which compares the files of the default and ``SFH_NO_SPEC`` builds for every test listed in both with the same seed. A difference, a missing file or one without its closing line fails, unless the test is listed as ``equiv/NAME`` in the known failures.

Unit benches
============

``make unit-spc`` runs the speculation controller with the fair-value unit behind it (``tb_sfh_spc``), and ``make unit-fv`` runs the fair-value unit alone (``tb_sfh_fv``). Both take their stimulus from the venue generator and their expected values from the reference model.

The ``unit-spc`` bench is built with 256 symbols instead of 4,096, through the define ``SFH_BENCH_SYMBOLS`` that ``UNIT_SPC_SYMBOLS`` in ``dv/unit/spc/spc.mk`` sets. The per-symbol state flops of ``sfh_spc_state`` make up most of the generated model at the full count. The symbol field keeps its 12 bits, the venue draws symbols below 256 only, the reset sweep covers the 256 entries, and the pick of ``sfh_spc_pick`` searches 4 groups of 64 symbols instead of 64 groups. A ``random`` scenario that draws 4,096 symbols runs with 256, which changes the stimulus of ``random_a:101``. The replay buffer keeps its 8,192 rows, because the reference model's replay buffer limit is fixed at that depth and the array costs no build time. The ``unit-fv`` bench, the top-level testbench and synthesis use the full sizes of ``sfh_params.vh``.

Limits of the checks
====================

The symbol state banks are not visible at the ports, so the final state is compared through the last final record of each symbol (fair value and applied point), or its last ``RESTORE`` record. Book fields and the tick are compared only through the fair values they produce. The gate windows are taken from the record stream with the skew allowance above, so a hedge fired within that allowance of a window's end is not caught. A restored symbol is not clean until the scan or a walk has applied what it logged, but that point is not visible at the ports. Its gate window therefore ends at the ``RESTORE`` record, except in ``dr05_snapshot_after_live`` and ``dr10_restore_in_gap``, where it ends at the record of the symbol's last message offered before the snapshot.

The hedge value check has two limits. A ``COMMIT`` record bars older values only from hedges taken up to 24 cycles before it at the port. A record stall longer than that lets a hedge that follows the flip but leaves more than 24 cycles ahead of the ``COMMIT`` record carry an older value unnoticed. The first hedge of a symbol after a ``RESTORE`` record is not checked against the band around the restored value.

Readings
========

Where the interface specification leaves an outcome open, the tests take the reading below.

* A session change is a lost interval, so the ``LOST`` counter counts it along with the ``LOST`` records.
* A new session numbers its messages from 1 again. No message record may follow the ``SESSION`` record until a snapshot restores a symbol, because every symbol is stale.
* A retransmission of a retired session on the recovery stream is counted in ``RETIRED`` and in ``LATE_FILLS``.
* A frame that triggers the window limit may be dropped and its range requested as a new gap (the ``DROPPED`` counter names the window limit), so ``overflow_two_gaps`` answers every request after the first two.
* A corrupted line A frame during a gap may reveal one gap of its own range, which line B fills in B-wait, and that gap is counted in ``GAPS``.
* A ``LOST`` record makes every symbol stale from the commit point at that moment, which the model takes as the first sequence number not yet delivered below the interval. The tests therefore let a loss be declared only while no scan is catching up.
* A snapshot record is decided by the model when its frame's last beat is taken, against the ``LOST`` and ``SESSION`` records seen by then. The tests send snapshots at least 300 cycles after such a record and long before the next one. A record within 256 sequence numbers of the replay buffer limit is left undecided, and an undecided record fails the test.
* A request's timeout is the ``REQ_TIMEOUT`` value at its acceptance. ``snapshot_before_loss`` lowers the register between two requests to get gaps lost out of order, and the scoreboard bounds each gap's lifetime with the value its last request was taken with.
* A recovery frame is a late fill when it is of a retired or never-seen session, or keeps no message and reaches into one of the last four lost intervals.

Coverage
========

``make coverage`` builds the top-level testbenches and the unit benches again with ``--coverage-line --coverage-toggle --coverage-user``, runs the top-level lists of the three builds and both unit benches, merges their data with ``verilator_coverage`` into ``build/coverage/merged.dat`` and prints one row per unit. The test builds of ``make test`` carry no coverage, because it doubles their generated code and slows the runs about six times. Each run writes its own file under ``build/tb/BUILD/cov/``, ``build/unit_fv/cov/`` or ``build/unit_spc/cov/``. A run that left no data file fails the target, unless it is a listed known failure, which stops at its assertion before the data are written. A line of the merged file that the report cannot parse also fails it.

A line point is a statement block or one arm of a branch. Points are counted by source position and summed over instances, builds and benches, so a point is covered when any instance ran it in any run. The target is 90% of the line points of each unit, one unit per directory under ``rtl/``. A unit below it fails ``make coverage`` unless it is listed as ``coverage/UNIT`` in the known failures. Toggle coverage is printed beside it with no target. Verilator gives no toggle points to vectors wider than 256 bits, such as the per-symbol state vectors of ``sfh_spc_state``. The testbenches and the assertion checkers are excluded by ``dv/coverage/sfh_cov.vlt``. Every uncovered point is written to ``build/coverage/uncovered.txt``.

``make coverage`` has not been run to its end. The figures below come from a partial run of its coverage builds on this RTL, with the runs that had ended when they were measured: 43 of the 61 tests then in ``TOP_TESTS_default``, 14 of the 35 tests of ``TOP_TESTS_no_lineb``, the 18 runs of ``unit-spc`` (built with 256 symbols) and the eight runs of ``unit-fv``. The ``SFH_NO_SPEC`` list was not run with coverage, so the lines that exist only in that build are not counted. The tests of ``TOP_TESTS_COVER`` came later and are not in these figures. The merge and the report are those of ``coverage-report``. The ``unit-msx`` bench has no coverage build, so its runs are never counted. The coverage testbench of the default build is about 176 MB of generated C++, and its compile takes hours on a shared machine under load.

.. list-table:: Line and toggle coverage per unit
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Line points covered
     - Toggle points covered
     - Target (90% of line points)
   * - ``arb``
     - 293 of 302 (97.0%)
     - 41,809 of 42,712 (97.9%)
     - met
   * - ``common``
     - 27 of 27 (100.0%)
     - 11,464 of 11,544 (99.3%)
     - met
   * - ``fv``
     - 1,171 of 1,171 (100.0%)
     - 48,712 of 49,266 (98.9%)
     - met
   * - ``ing``
     - 190 of 196 (96.9%)
     - 30,815 of 31,518 (97.8%)
     - met
   * - ``msx``
     - 107 of 112 (95.5%)
     - 7,994 of 8,218 (97.3%)
     - met
   * - ``out``
     - 206 of 226 (91.2%)
     - 20,395 of 20,822 (97.9%)
     - met
   * - ``spc``
     - 474 of 488 (97.1%)
     - 137,215 of 145,220 (94.5%)
     - met
   * - ``sym``
     - 53 of 59 (89.8%)
     - 2,762 of 3,342 (82.6%)
     - below
   * - ``top``
     - none (instances and assignments only)
     - 8,394 of 8,416 (99.7%)
     - no line points

Every uncovered point of that measurement is listed below by line. The points of ``sym`` are described after the table. The others have not been examined yet, so none of them is known to be dead, and each needs a test or a reason.

.. list-table:: Uncovered line points
   :header-rows: 1
   :widths: 30 70

   * - File
     - Lines
   * - ``rtl/arb/sfh_arb_gaps.v``
     - 254
   * - ``rtl/arb/sfh_arb_keep.v``
     - 196, 211, 230, 235, 236
   * - ``rtl/arb/sfh_arb_seq.v``
     - 192, 292
   * - ``rtl/arb/sfh_arb_xfer.v``
     - 246
   * - ``rtl/ing/sfh_ing.v``
     - 157, 319, 439, 441, 445, 447
   * - ``rtl/msx/sfh_msx_walk.v``
     - 144, 374, 415, 416, 417
   * - ``rtl/out/sfh_out_gate.v``
     - 116
   * - ``rtl/out/sfh_out_regs.v``
     - 208, 209, 210, 211, 216, 217, 218, 219, 220, 221, 244, 246, 357, 389, 390, 391, 392, 393, 394
   * - ``rtl/spc/sfh_spc_decide.v``
     - 394, 401, 518, 537, 545, 554, 557, 577, 596
   * - ``rtl/spc/sfh_spc_mirror.v``
     - 134, 223
   * - ``rtl/spc/sfh_spc_walk.v``
     - 206, 430, 496
   * - ``rtl/sym/sfh_sym.v``
     - 175, 179, 185, 237
   * - ``rtl/sym/sfh_sym_stash.v``
     - 56, 62

The six points of ``sym`` are a host write to a stash entry (``sfh_sym.v`` line 175, the arm that sends such a write past the set-row read, and ``sfh_sym_stash.v`` lines 56 and 62), a host read and a host write of a set row that wait because a lookup or the sweep holds the bank in that cycle (``sfh_sym.v`` lines 179 and 185), and a lookup that hits in bank 1 (``sfh_sym.v`` line 237). None of them is dead. The table writes of ``cover_register_map`` under full-rate traffic reach lines 179 and 185 (see `Separate runs`_). The venue fills bank 0 first and places a locator in bank 1 or the stash only when the four ways of its bank-0 set are taken, which happens with the table of 4,096 symbols. ``locators_under_traffic`` and ``locator_full_load`` load that table and move locators while line A runs at full rate, which is what the other four points need, but neither has been run with coverage.

Functional coverage
-------------------

The monitors are bound checkers in ``dv/checkers/sfh_cov_*.sv``. They read internal signals to tell where the design is, and check nothing. Their covergroups are plain coverpoints and crosses, and the report reads the bins from the data file because ``get_coverage()`` returns 0 in Verilator. A bin that is never hit fails ``make coverage`` unless ``dv/coverage/waivers.txt`` lists it with its reason. A reason in that file states why the design or the specification rules the bin out. A bin that a test can reach is not waived.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Covergroup
     - Bound to
     - Bins
   * - ``cg_gap_phase``
     - ``sfh_arb_gaps``
     - Open gaps (0 to 4) crossed with the phase of each entry in the same cycle: B-wait (held), real with no request accepted yet, requested (first request accepted, no retry), retried, lost.
   * - ``cg_lost_cause``
     - ``sfh_arb_gaps``
     - A gap given up after its last retry timed out, a gap given up at its life limit, the oldest gap declared lost by the window limit (the replay buffer would overflow), a session change with a gap open, and the lost interval of any session change.
   * - ``cg_gap_corner``
     - ``sfh_arb_gaps``
     - A fill frame that starts below every gap it fills, so its lower part repeats delivered numbers (half duplicate and half fill). The window limit with two or more gaps open. A session change with a gap open.
   * - ``cg_retrans_mid_snapshot``
     - ``sfh_ing`` (recovery)
     - A snapshot frame that follows a retransmission frame that followed another snapshot frame.
   * - ``cg_sym_move``
     - ``sfh_spc_state``
     - Every change of a symbol's state from one of the six states to another, through the write port, the flip, the end of a scan or a ``LOST`` or ``SESSION`` record.
   * - ``cg_live_walk``
     - ``sfh_spc_state``
     - A live or cut-through message read for a symbol that is lagging and walking (a live message for a symbol being replayed).
   * - ``cg_record_kind``
     - ``sfh_out``
     - Every record kind taken at the port.
   * - ``cg_drop``
     - ``sfh_out``
     - Every line counter that counts a dropped frame or message (``BAD_FCS`` to ``DROPPED``) crossed with the line.
   * - ``cg_register``
     - ``sfh_out``
     - Every named register, every table and counter range and the unmapped space, crossed with read and write.
   * - ``cg_table_write``
     - ``sfh_out``
     - A write to each host table (groups, locators through ``LOC_CMD``, types, the three exponent tables, bands) within 256 cycles of the end of a frame on any line.
   * - ``cg_record_stall``
     - ``sfh_out``
     - ``m_rec_tready`` low while a ``REPLAY`` record waits, and while a walk is pending.

In the partial measurement above 153 of the 267 bins were hit. The bins below can never be hit and are waived.

.. list-table:: Waived bins
   :header-rows: 1
   :widths: 50 50

   * - Bins
     - Reason
   * - ``cg_gap_phase``: ``x_open_phase.open[0]_x_bwait``, ``x_open_phase.open[0]_x_real_gap``, ``x_open_phase.open[0]_x_requested``, ``x_open_phase.open[0]_x_retried``
     - An entry in this phase is itself counted as an open gap.
   * - ``cg_gap_phase``: ``x_open_phase.open[4]_x_lost``
     - There are four gap entries (``SFH_NUM_GAPS``), so with four gaps open no entry is left to hold a lost gap.
   * - ``cg_record_kind``: ``cp_kind.stale``
     - Every event that makes a symbol stale makes all of them stale and is reported by a ``LOST`` or ``SESSION`` record, or by none for ``INIT_STALE``. The specification names no event that makes one symbol stale alone, and the design has no source of kind 9 (interface specification, Records and Snapshots).
   * - ``cg_drop``: ``x_line_reason.line_r_x_group_miss``
     - The recovery stream is not group-filtered (interface specification, Frames).
   * - ``cg_drop``: ``x_line_reason.line_r_x_fifo_ovf``
     - The recovery stream deasserts ``s_r_tready`` while a frame does not fit and loses nothing (interface specification, Line FIFOs).
   * - ``cg_sym_move``: ``cp_move.clean_to_restoring``, ``cp_move.spec_to_restoring``, ``cp_move.poisoned_to_restoring``, ``cp_move.lagging_to_restoring``
     - Not a transition of the specification. A snapshot record restores only a stale symbol and is ignored for any other (interface specification, Snapshots).
   * - ``cg_sym_move``: ``cp_move.clean_to_lagging``, ``cp_move.spec_to_lagging``
     - Not a transition of the specification. A symbol becomes lagging only at the end of a scan, from poisoned or restoring (interface specification, Message handling).
   * - ``cg_sym_move``: ``cp_move.lagging_to_spec``, ``cp_move.poisoned_to_spec``
     - Not a transition of the specification. Only a clean or speculative symbol becomes speculative (interface specification, Message handling).
   * - ``cg_sym_move``: ``cp_move.restoring_to_poisoned``
     - Not a transition of the specification. A fill of a restoring symbol leaves it restoring (interface specification, Message handling).
   * - ``cg_sym_move``: ``cp_move.restoring_to_spec``
     - Not a transition of the specification. A restoring symbol is never speculative (interface specification, Snapshots).
   * - ``cg_sym_move``: ``cp_move.stale_to_clean``, ``cp_move.stale_to_lagging``, ``cp_move.stale_to_poisoned``, ``cp_move.stale_to_spec``
     - Not a transition of the specification. A stale symbol leaves that state only through a restore (interface specification, Snapshots).

Every other bin that the partial measurement left open can be reached and has no waiver, so ``make coverage`` fails until a measurement hits it. The table names the test meant to reach each group, or the condition that no test creates yet. Every bin assigned below to a ``cover_`` test or to ``retrans_mid_snapshot`` was hit in the `Separate runs`_, where ``corruption_campaign`` was not run.

.. list-table:: Open bins without a waiver
   :header-rows: 1
   :widths: 50 50

   * - Bins
     - Reached by
   * - ``cg_register``: every open bin of ``cp_reg`` and ``x_reg_dir``
     - ``cover_register_map``
   * - ``cg_table_write``: ``cp_traffic.under_traffic`` and every bin of ``x_table_traffic``
     - ``cover_register_map``
   * - ``cg_gap_phase``: ``x_open_phase.open[2]_x_retried``, ``x_open_phase.open[3]_x_retried``, ``x_open_phase.open[4]_x_retried``, ``x_open_phase.open[2]_x_lost``, ``x_open_phase.open[3]_x_lost``
     - ``cover_gaps_retried_lost``
   * - ``cg_lost_cause``: ``cp_cause.life_limit``
     - ``cover_life_limit``
   * - ``cg_record_stall``: ``cp_stall.during_replay``, ``cp_stall.during_walk``
     - ``cover_record_stall``
   * - ``cg_drop``: ``cp_reason.fifo_ovf``, ``x_line_reason.line_a_x_fifo_ovf``, ``x_line_reason.line_b_x_fifo_ovf``
     - ``cover_fifo_overflow``
   * - ``cg_drop``: ``cp_reason.ip_hdr``, ``cp_reason.ip_csum``, ``cp_reason.udp_len``, ``cp_reason.group_miss``, ``cp_reason.trunc``, and the crosses of these reasons, ``bad_fcs``, ``overrun`` and ``count`` with the lines that can count them
     - ``corruption_campaign``, which corrupts line A and B frames in every kind and recovery answers in kinds drawn at random
   * - ``cg_retrans_mid_snapshot``: ``cp_mid.retransmission_mid_snapshot``
     - ``retrans_mid_snapshot``, which sends two snapshot frames, two retransmission frames and two more snapshot frames
   * - ``cg_drop``: ``x_line_reason.line_a_x_duplicate``, ``x_line_reason.line_a_x_retired``
     - No test yet. A line A frame must arrive after line B has delivered its range, or after its session was retired, while the venue lets line B lag line A only. ``cover_fifo_overflow`` cuts frames on both lines but did not reach the first.
   * - ``cg_drop``: ``x_line_reason.line_b_x_dropped``, ``x_line_reason.line_b_x_unknown_loc``, ``x_line_reason.line_r_x_duplicate``
     - No test yet. A good line B frame must be dropped for the window limit or a missing gap entry, a line B frame that fills a line A loss must hold a message with an unknown locator, and a recovery frame must arrive whose whole range has been delivered.
   * - ``cg_sym_move``: ``cp_move.clean_to_poisoned``
     - Hit in the separate runs.
   * - ``cg_sym_move``: ``cp_move.lagging_to_poisoned``
     - No test yet. A fill must reach a symbol while it walks.
   * - ``cg_sym_move``: ``cp_move.poisoned_to_stale``, ``cp_move.restoring_to_lagging``
     - Hit in the separate runs.
   * - ``cg_sym_move``: ``cp_move.lagging_to_stale``, ``cp_move.restoring_to_stale``
     - No test yet. A ``LOST`` or ``SESSION`` record must go out while a symbol walks or is restoring. The recovery tests that have not been run with coverage may reach them.

The tests of ``TOP_TESTS_COVER`` in ``dv/tests.mk`` were written for the bins above. Each also checks the outcome against the model or the specification.

.. list-table:: Coverage tests
   :header-rows: 1
   :widths: 24 6 70

   * - Test
     - Seed
     - Stimulus and checks
   * - ``cover_register_map``
     - 70
     - 16 symbols, line A at full rate, one loss filled after 300 cycles. With ``ENABLE`` clear, every configuration register is written with a legal value and read back against the model, then written back. The group and type tables read back as written, the write-only tables and ``LOC_CMD`` read zero, every read-only register keeps its value after a write, and a write to an unmapped address ends with ``pslverr``. ``IRQ_STATUS`` reads zero before traffic, the loss sets its gap cause and ``irq`` with that cause enabled, and a write of one clears both. Under traffic each table (group, type, three exp tables, band, one locator) is written again with the value the model holds, each within 256 cycles of the end of a frame, and the records must match the model.
   * - ``cover_gaps_retried_lost``
     - 71
     - 8 symbols, line A only, four losses two frames apart, never answered, ``REQ_TIMEOUT`` 2,000 and ``RETRY_LIMIT`` 1. Four gaps must be open at once, each retried once, and four ``LOST`` records must go out.
   * - ``cover_life_limit``
     - 72
     - 8 symbols, one loss never answered, ``REQ_TIMEOUT`` 2,000 and ``RETRY_LIMIT`` 1. ``m_gap_tready`` is held low from 256 cycles before the retry is due, so the gap reaches its life limit with the retry waiting. The ``LOST`` record must come no earlier than 4,016 cycles after the first request was accepted and within 64 cycles after that, and no retry may be accepted before it.
   * - ``cover_record_stall``
     - 73
     - As ``gap_fill`` with ``m_rec_tready`` high 60% of cycles. The run must have ``REPLAY`` and ``SYM_COMMIT`` records, and the record stream must stall both with a ``REPLAY`` record waiting and while a symbol is between its first ``REPLAY`` record and its ``SYM_COMMIT`` record.
   * - ``cover_fifo_overflow``
     - 74
     - 16 symbols, lines A and B at full rate, line B lagging 100 cycles. ``m_rec_tready`` is held low for 4,000 cycles after 2,000 cycles of traffic. ``FIFO_OVF`` of both lines must count, the cut frames must be requested as gaps, and every record must match the model.

Separate runs
-------------

The tests below were run from a coverage build of the default testbench made outside ``make coverage``, on the RTL of commit e86f704. The build used the Verilator flags of ``make coverage`` and compiled the generated C++ at ``-O0`` instead of ``-O1``, which changes no coverage point and took the compile to 17 minutes. Each test ran with its listed seed and a wall-clock guard of 1,800 s, four at a time. Their data were merged with ``verilator_coverage`` and reported by ``dv/coverage/cov_report.py``, the two steps of ``coverage-report``. No other test, no other build and no unit bench was run in this form.

.. list-table:: Tests of the separate runs
   :header-rows: 1
   :widths: 40 10 50

   * - Test
     - Seed
     - Result
   * - ``cover_register_map``
     - 70
     - passed
   * - ``cover_gaps_retried_lost``
     - 71
     - passed
   * - ``cover_life_limit``
     - 72
     - passed
   * - ``cover_record_stall``
     - 73
     - passed
   * - ``cover_fifo_overflow``
     - 74
     - passed
   * - ``dr08_walk_live``
     - 21
     - passed
   * - ``retrans_mid_snapshot``
     - 42
     - passed
   * - ``dr10_restore_in_gap``
     - 41
     - passed
   * - ``session_reset_in_gap``
     - 35
     - passed
   * - ``snapshot_restore``
     - 27
     - passed
   * - ``snapshot_before_loss``
     - 43
     - passed

.. list-table:: Line and toggle coverage of the separate runs alone
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Line points covered
     - Toggle points covered
     - Target (90% of line points)
   * - ``arb``
     - 281 of 302 (93.0%)
     - 41,247 of 42,712 (96.6%)
     - met
   * - ``common``
     - 27 of 27 (100.0%)
     - 8,847 of 8,960 (98.7%)
     - met
   * - ``fv``
     - 1,081 of 1,171 (92.3%)
     - 16,218 of 16,422 (98.8%)
     - met
   * - ``ing``
     - 186 of 196 (94.9%)
     - 25,892 of 26,528 (97.6%)
     - met
   * - ``msx``
     - 107 of 112 (95.5%)
     - 7,956 of 8,218 (96.8%)
     - met
   * - ``out``
     - 222 of 226 (98.2%)
     - 20,308 of 20,822 (97.5%)
     - met
   * - ``spc``
     - 451 of 488 (92.4%)
     - 100,130 of 108,522 (92.3%)
     - met
   * - ``sym``
     - 55 of 59 (93.2%)
     - 2,760 of 3,342 (82.6%)
     - met
   * - ``top``
     - none (instances and assignments only)
     - 8,386 of 8,416 (99.6%)
     - no line points

These 11 runs alone reach the line target in every unit. Line points are counted by source position, so further runs can only raise these figures, except in ``spc``, whose ``SFH_NO_SPEC`` code adds points of its own. ``sym`` has no code that depends on the build, so it meets its target, and ``coverage/sym`` is no longer listed as a known failure. The toggle totals of ``common``, ``fv`` and ``spc`` are smaller than in the partial measurement because the unit benches, whose instances add toggle points, were not run. Of the functional bins 197 of 267 were hit, and the bins that the table of open bins assigns to the five coverage tests and to ``retrans_mid_snapshot`` were all among them.

Continuous integration
======================

``.ci/run`` installs what is missing (after one ``apt-get update``) and runs ``make -j"$(nproc)" -O lint test elab mutants-ci`` and then ``make formal``. The three testbenches build side by side and share the job slots with lint, elaboration and the unit benches. The compiler cache is used when ``ccache`` is present. ``mutants-ci`` runs every row of the mutant table, the rows of the unit benches each on its own copy and the top-level rows on one schema bench, and prints the counts of the whole table (see the chapter on planted RTL faults). Coverage (``make coverage``) runs outside CI.

Most of the run is the C++ compile of the three top-level testbenches. More than half of the generated code comes from ``sfh_spc_state``, whose per-symbol processes Verilator emits once for each of the 4,096 symbols, and its elaboration also takes most of Verilator's own time. The model's evaluation code (``OPT_FAST``) and the runtime library (``OPT_GLOBAL``) are compiled at ``-O1`` and the construction and settle code (``OPT_SLOW``), which runs once, at ``-O0``, in place of Verilator's ``-Os``. ``--hierarchical`` is not used, because the bound checkers reach into ``sfh_spc_state`` and a hierarchical block hides its internals.

The figures below were measured in this repository on the shared 8-core machine at a load average of 15 to 41, so they are slower than an idle machine would give.

.. list-table:: Compile time of single generated files of the default testbench, three levels run side by side
   :header-rows: 1
   :widths: 40 20 20 20

   * - File
     - ``-O0``
     - ``-O1``
     - ``-Os``
   * - Evaluation of ``sfh_spc_state`` (0.9 MB)
     - 16.7 s
     - 24.0 s
     - 108.1 s
   * - Timing coroutines and sequential evaluation (2.2 MB)
     - 32.2 s
     - 140.4 s
     - 263.6 s
   * - Settle code (0.9 MB)
     - 23.5 s
     - 50.9 s
     - 350.2 s

.. list-table:: Default testbench
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Measured
   * - Generated C++, without coverage
     - 104 MB, of which 33 MB construction and settle code
   * - Generated C++, coverage build
     - 172 MB, of which 77 MB construction and settle code
   * - Build with an empty compiler cache, coverage build, ``-j4``, alone (``make tb-build-default TB_BUILD_JOBS=4``)
     - 47 min 17 s wall, 1,625 s of processor time, at a load average of 36 to 41
   * - Processor time per test, coverage build (``smoke``, ``gap_fill``, ``latency``, ``random_a``)
     - 26.5 s, 31.4 s, 31.5 s and 43.4 s (190 to 291 s wall each at that load)

.. list-table:: ``sfh_fv`` bench, built side by side with an empty compiler cache (``make unit-fv NPROC=2``), then the ``venue`` run of 400,000 updates
   :header-rows: 1
   :widths: 40 30 30

   * - Build
     - C++ compile (wall)
     - ``venue`` run (processor time)
   * - ``-Os``, no coverage
     - 310 s
     - 3.8 s
   * - ``-O1``, no coverage
     - 283 s
     - 3.0 s
   * - ``-O1``, coverage (built earlier, at a similar load)
     - 822 s
     - 19.8 s

In the ``sfh_fv`` bench coverage makes the run 6.5 times slower. A run of ``.ci/run`` with coverage builds of the three testbenches and the proofs in the same make, on a clean clone with an empty compiler cache and with two layout runs and a synthesis on the machine, had not finished its testbench builds after 96 minutes. Verilator had concatenated the generated files of the ``SFH_NO_SPEC`` testbench into a few compile units, one of which took over 80 minutes alone. The test builds are therefore plain builds, every generated file is compiled on its own (``--output-groups 0``), and ``make coverage`` builds the testbenches and unit benches again with the coverage flags.

Not measured: a whole run of ``.ci/run`` on a clean clone with the present settings, the build and run times of the default testbench without coverage or at ``-Os`` (the reference build was stopped to free the machine), and ``--output-split-cfuncs``.

Options
=======

``+trace`` prints every frame seen, every control record and every gap request. ``+committed=FILE`` moves the committed output. ``+apb_trace`` prints every APB cycle. ``+symbols=N`` overrides the symbol count of a test and ``+snap_shift=N`` moves the snapshot point of ``snapshot_restore``, both for exploring outside the list.
