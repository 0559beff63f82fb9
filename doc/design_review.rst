=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show with a failing case. A second reading of the plan added DR-18 to DR-23. DR-24 to DR-43 come from later reviews of the landed RTL, of the walk redesign and of the planned read-ahead stage, from the protocol models and from failing tests. Each row gives the case, its severity, the fix now in the design, and the test or run that covers it. A row whose cover is "planned" or "open", or whose test fails, has no passing test yet and is listed in the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 7 33 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - DR-01
     - The last fill flips every speculative symbol while a cut-through post-gap frame is in flight. That frame then fails its FCS, so its message was committed, corrected, and applied again when line B delivered it.
     - data corruption
     - Only an in-order frame with no real gap open goes cut-through. Post-gap frames, fills and snapshots are forwarded only after their own end checks pass.
     - ``dr01_postgap_bad_fcs`` (passes)
   * - DR-02
     - Gap G2 fills before G1, storing a fill for symbol Z. When G1 fills, Z's walk flips Z before the scan applies Z's stored fill at 135, so 125 is applied twice and 135 out of order.
     - data corruption
     - After the last gap closes the scan passes the last stored row before any poisoned symbol becomes lagging and walks. Replay is idempotent through the per-symbol applied point.
     - ``dr02_reverse_fill`` (passes), and ``dr02_reverse_fill`` of the speculation unit testbench
   * - DR-03
     - The flip waited for the scan of up to thousands of rows, so untouched symbols missed the 16-cycle resume target.
     - missed target
     - Speculative symbols flip in the cycle the last missing message passes the speculation controller. The scan afterwards touches only poisoned and restoring symbols.
     - ``fill_commit_latency`` (passes)
   * - DR-04
     - The arbiter started line A's next long post-gap frame cut-through just before line B's fill arrived, so the fill waited a frame time and missed the lag plus 32 cycles target.
     - missed target
     - B-wait hold: frames beyond a gap stay in their FIFO while the other line can still fill in order, and the 128-bit read path drains the backlog.
     - ``lineb_loss`` and ``lineb_lag_sweep`` (pass)
   * - DR-05
     - A snapshot as of N arrives after the symbol moved past N. The first plan either discarded it forever or restored it without the later messages.
     - hang or stale symbol signalling
     - Stale symbols log their messages. A restore sets committed state as of N and the scan applies the logged rows above N before the symbol turns clean. Only a snapshot older than the buffer is late.
     - ``dr05_snapshot_after_live`` (passes)
   * - DR-06
     - A corrupted locator in a bad-FCS post-gap frame appended a row to the wrong chain. The range was refilled for the right symbol and one slot sat on two chains.
     - data corruption or hang
     - Post-gap frames are verified before use (DR-01). Appends from the one cut-through frame are undone from a one-frame log of old tails on a bad verdict.
     - ``dr06_bad_locator`` (passes), and ``dr06_bad_append`` of the speculation unit testbench
   * - DR-07
     - A bad-FCS frame whose sequence field jumped by 2^20 triggered the window limit at header time and declared a real gap lost.
     - data corruption
     - Only a verified frame can open a gap, change the session or trigger the window limit. A cut-through frame can only extend ``expected``.
     - ``dr07_corrupt_sequence`` (passes)
   * - DR-08
     - A walk item and a provisional fill write interleaved on one symbol's other bank.
     - data corruption
     - Provisional writes happen only with no real gap open, walks run only with no real gap open, and a message of the cut-through frame for a symbol with pending rows is appended, never applied.
     - ``dr08_walk_live`` (passes), and ``dr08_gap_in_walk`` of the speculation unit testbench
   * - DR-09
     - After line A moved to session S2, line B's S1 frames looked new in S2 terms, stalled line B and later switched the block back to S1.
     - data corruption, stalled line
     - Retired sessions are remembered and their frames dropped and counted. Only a verified frame on line A or B with a never-seen session starts a change.
     - ``session_reset_in_gap`` (passes)
   * - DR-10
     - A restored symbol still marked speculative was flipped back to its stale speculative bank.
     - data corruption
     - Stale symbols are never speculative. A restore makes the symbol restoring, which no flip touches.
     - ``dr10_restore_in_gap`` (passes)
   * - DR-11
     - At one beat per cycle a one-frame backlog took about 27 frames to clear, and a four-frame fill could not finish inside the window.
     - missed target
     - The FIFO read and splitter path is 128 bits wide.
     - ``bwait_hold_latency`` (passes). Five line A losses filled by line B in B-wait at full rate hold 7 to 9 frames each for about 335 cycles. From the frame beyond each loss, the latency falls from frame to frame and is back within 48 cycles 14 to 16 frames later, 277 to 307 cycles after the loss closed, and every later frame meets 48 cycles (worst 47), as the interface specification requires (section Latency).
   * - DR-12
     - Same cause as DR-04, computed with full frames at a lag of 390 cycles (suppression of lag plus 177 cycles).
     - missed target
     - As DR-04.
     - ``lineb_lag_sweep`` (passes)
   * - DR-13
     - The in-band flip crossed the whole fair-value pipeline and reached the hedge gate 33 cycles after the fill.
     - missed target
     - The flip acts on the state bits at once and reaches the hedge gate directly, in order with the stream.
     - ``fill_commit_latency`` (passes)
   * - DR-14
     - One 1,024-entry exp table leaves an alpha error of about 2^-8.6, which gives up to 2^-6.6 of fair-value error per update.
     - missed target
     - Alpha is the product of three 1,024-entry tables over 10-bit slices of the tick delta, exact per tick.
     - ``make accuracy`` (passes)
   * - DR-15
     - A 51-bit sequence tag left no room for the size field, so the replay row exceeded 128 bits.
     - unbuildable
     - The row keeps a 16-bit tag of sequence bits above the slot index, because validity comes from the sequence state. The row is exactly 128 bits.
     - ``dr15_row_layout`` (passes)
   * - DR-16
     - 4,096 arbitrary locators in 1,024 sets of 4 ways is a load of 1.0, and with one hashed set about 800 would not fit.
     - missed capacity
     - Two candidate sets read in the same cycle, host placement with relocation, and a 128-entry stash for what two-choice placement leaves.
     - ``locator_full_load`` (passes). The venue's placement of 4,096 locators at load 1.0 leaves 97 in the stash. Under full-rate traffic the stash is filled to 128, 519 moves and 192 rewrites follow (every stash entry rewritten), and every one of the 4,096 symbols has a final record taken after the last table write. ``locators_under_traffic`` loads and moves the same table under traffic but requires neither a full stash nor a lookup after the last move.
   * - DR-17
     - The platform's 1R1W macro model is single-port unlike its Liberty and LEF views, and its RAM models OR write data into the old word.
     - wrong simulation
     - The project writes its own simulation models of the RAM wrappers and macros.
     - by construction: ``sfh_ram_sp``, ``sfh_ram_1r1w``
   * - DR-18
     - Gaps at 100 and 200 are open. 100 fills, 200 is declared lost, and every symbol turns stale. A snapshot of S as of 150, taken before the loss, is accepted because it is newer than the oldest buffered row. The scan applies S's rows above 150, passes 200, and S turns clean without message 200.
     - data corruption
     - A snapshot record whose N is below the highest last sequence number of any lost interval of the session is discarded and counted as late. The highest is used because gaps can be declared lost out of order.
     - ``snapshot_before_loss`` (passes)
   * - DR-19
     - Line A loses session X's last frame and then delivers session Y's first frame. The Y frame retires X, so line B's copy is dropped. No gap was open, so nothing is declared lost and every symbol stays clean without ten messages.
     - data corruption
     - Every session change is a lost interval, reported with a ``SESSION`` record, and every symbol turns stale until a snapshot restores it.
     - ``session_change_no_gap`` (passes)
   * - DR-20
     - With one gap lost and another open at 140, a snapshot restores S as of 200 and S turns poisoned. The retransmission of 140, an older bid for S, is applied in place on top of the snapshot, and the applied point falls back to 140.
     - data corruption
     - Every message, including fills and live messages, is checked against its symbol's applied point. A message at or below it only consumes its sequence number.
     - ``fill_below_snapshot`` (passes)
   * - DR-21
     - Four gaps are open and a frame with 500 to 509 would open a fifth, so both copies are dropped. After the four gaps fill, hedging resumes on books that lack 490 to 509, and no request goes out.
     - data corruption
     - The highest sequence number of a frame dropped for want of an entry is remembered. Hedging stays off until ``expected`` passes it, and the range opens as a gap when an entry frees.
     - ``fifth_gap_dropped`` (passes)
   * - DR-22
     - A hedge waits on ``tready`` when a verified frame reveals a gap. Keeping it valid delivers it during the gap, and withdrawing it breaks the stream protocol.
     - data corruption or protocol violation
     - The hedge stream has no ``tready``. Each hedge is valid for exactly one cycle, straight from the gate, and the quote engine must take it.
     - by construction: port list of ``sfh_top``
   * - DR-23
     - After the last gap closes, 4,000 rows wait on lagging symbols' chains when a new loss hits both lines. Holding the new gap until the walks finish overflows both line FIFOs and stalls live fair values.
     - lost frames, stalled fair values
     - A gap in B-wait becomes real when B-wait expires even with walks pending. A walk that reaches a row beyond the start of the oldest real gap flips its symbol there and continues speculatively. A fill for a symbol still walking waits until that flip.
     - ``walk_then_new_gap`` (passes)
   * - DR-24
     - A walk read one row of its chain every 2 cycles, and it finished only if no row had been appended since its tail was read. A fill touching one symbol with a long chain replayed at 0.5 messages per cycle, and a symbol with a message in every frame could stay lagging, with hedging off, for as long as its traffic lasted.
     - missed target, hedging held off
     - A walk context chases its chain one row per cycle, with the link store output driving the next read address. A walk that has caught up with ``expected`` closes under a hold of the next live item of its own symbol, and its ``SYM_COMMIT`` goes out within 2n + 40 cycles of the frame's ``VERDICT``.
     - ``replay_rate_one_chain`` and ``busy_symbol_walk`` (pass), speculation model (``make model``)
   * - DR-25
     - In the first design of the chase, a finish step decided from a stale tail could skip the row appended just before it.
     - data corruption
     - The finish step carries the slot it was issued for and is decided only against that slot.
     - speculation model, both configurations (``make model``)
   * - DR-26
     - While a caught-up walk closes, the held message of its symbol blocks every item behind it until the walk has replayed the ended frame's rows of that symbol, which can take up to 2n + 40 cycles for a frame of n kept messages. A frame behind it can miss the 48-cycle latency, and a B-wait fill behind it can stretch suppression past the lag plus 32 cycles. A ``FILL`` message of a lagging symbol is held in the same way until the walk flips, whether or not the walk is closing, and a walk that trails its symbol has no such bound.
     - missed target
     - None in the RTL. A close that starts at the end of the frame before a loss ends within 2n + 40 cycles of that frame's ``VERDICT`` record, and the line B copy of the loss arrives at least the lag after the end of that frame. A fill can therefore wait behind a close only when the lag is shorter than the close, and behind a trailing walk at any lag. Letting items of other symbols pass the held message needs a second input register with its own read-ahead of state bits and chain pointers, which is not designed, so the case stays open.
     - ``lineb_fill_behind_close`` (default top level, seed 46) lags line B by 390 cycles with 1% loss per line and, after each of four real gaps, loses two adjacent frames on line A every six frames. It measures every hole that line B alone fills, from the first beat of the line A frame that revealed it, or from the ``COMMIT`` record that closed a requested gap below it when that is later, to the last record among its messages that have no ``REPLAY`` record. The limit is the lag plus 32 cycles. The earlier measure ran to the last record of any kind from the reveal, and its seven holes over the limit (worst 891 cycles) were all revealed while a requested gap below them was still open, which keeps the gate shut (interface specification, section Pending decisions). Five of them had all their records before that gap closed. The other two (891 and 789 cycles) were filled just as it closed, and their records were ``REPLAY`` records of the scan and the walks after it, but for one ``PROVISIONAL`` record of the second. The state of a replayed symbol holds its hedges until its walk or the scan ends. The test now passes: 29 holes are measured, 4 more are applied only by replay and not measured, the worst is 419 cycles against 422, and the one hole recorded across the end of a walk of the busy symbol took 373 cycles. Run outside the suite at seeds 1 to 3, it also finds 419 cycles as the worst, with 418 cycles for a hole recorded across the end of a walk at seed 3, and at seed 1 it fails because no hole is recorded across the end of a walk. ``lineb_fill_close_short_lag`` (seed 48) runs the same stimulus at lags of 20, 60 and 120 cycles and passes. Its worst holes take 49, 89 and 149 cycles against 52, 92 and 152, and so do the worst of the two, two and one holes recorded across the end of a walk of the busy symbol. Whether a fill waited behind a closing hold is not visible at the ports, and no run delayed a fill past the limit, so the case found by reasoning has no failing test.
   * - DR-27
     - The walk-finish bound allows 40 cycles after a stall of the record stream, which no test checks, because ``busy_symbol_walk`` never stalls ``m_rec_tready``.
     - unverified bound
     - None needed if the bound holds.
     - ``walk_finish_after_stall`` (passes)
   * - DR-28
     - The specification says that a walking symbol hit by the window limit becomes stale, while the arbiter drops the frame past the lower of ``C`` and the lowest walk position plus 8,192, counts it, and recovers its range as a gap. The test of this case then found that a frame beyond ``expected`` opened its gap without the window check, so the gap moved ``expected`` past the window base plus 8,192 when it left B-wait. A walk that started after that counted its head back from ``expected`` and took the row 8,192 below for its own, and a fill of such a gap could overwrite a row that a walk had still to read.
     - specification error, data corruption
     - The specification now gives the arbiter's behaviour (interface specification, section "Window limit and gap entries"). The window base is the lowest of ``C``, the scan pointer and the lowest row a lagging symbol has still to replay, and a good frame past the base plus 8,192 is dropped, counted in ``DROPPED`` and recovered as a gap, so the window limit makes no symbol stale. The ``STALE`` record kind and interrupt bit 6, which nothing produces since, are reserved. The test of this row found DR-61. A frame beyond ``expected`` is now checked against the arbiter's full window limit before it opens its gap, with the session and snapshot holds, which end when ``sfh_spc`` has taken the held frame. When the frame does not fit, it waits at its head while the limit can still rise and is otherwise dropped and counted in ``DROPPED``, unless the gap-table limit applies first (arbiter unit document, section Window limit). The bound checker of ``sfh_spc`` asserts that ``expected`` stays within 8,192 of the walk bound while walks are pending, and that every row a walk reads is the row its slot holds.
     - ``dr28_walk_window`` (default top level, seed 47, passes) throttles the record stream to 30% from the ``COMMIT`` record on, so the walks of the busy symbol hold the window base while line A runs at full rate, and checks that a frame was dropped while a walk held the base. On the RTL without the fix of DR-61 it stops at the bound checker at cycle 59,033. With that fix and without the window check of a frame beyond ``expected``, committed records of symbols 2 to 6 carry fair values other than the model's from cycle 115,365, and sequence 20070 commits twice (a ``REPLAY`` record after its ``COMMITTED`` record). With both fixes every committed value equals the model's, and all 243 dropped line A frames are dropped while a walk holds the base. The venue now stops at 850 frames (137,473 cycles). At 1,000 frames, run on the RTL whose check of a frame beyond ``expected`` still took the earlier snapshot hold, which only a committing frame released (this test takes no hold), the line runs on under the throttle until the frames dropped under the walks, one gap from 18,774 to 24,080, are declared lost by the gap-table limit at cycle 117,578 before the recovery stream fills them. The model refuses that ``LOST`` record because every message was offered in a good frame. That run is kept as ``dr28_walk_window_long`` (seed 47). The window limit, not the gap-table limit, declares that gap lost (``WINDOW`` reads 1), because the frame from 26,950 to 26,983 would move ``expected`` past ``C + 8192`` before the recovery stream answers at cycle 119,017. This is the replay buffer overflowing under sustained overload, which the interface specification (section "Window limit and gap entries") now states, and every symbol, the walking one included, is then stale until restored. The model takes a lost interval of offered messages as a window loss only for the oldest gap and after a good frame that ended more than 8,192 past its first number, and the test passes with one such loss, while ``dr28_walk_window`` runs 850 frames with none.
   * - DR-29
     - A snapshot that moves the scan pointer back while a walk is closing restarts that walk at its chain head and drops its hold, so with a long chain and a message of the symbol in every frame the walk-finish bound is missed. Only a bad ``VERDICT``, ``LOST`` or ``SESSION`` record lifts the bound.
     - missed bound
     - The flush of such a restore no longer frees the walk contexts or clears the walking bits. It drops the entries in flight, and every context rewinds: a running context continues after its last decided row, or reads its head again when it has decided none, and a context waiting for its start step sends it again. A context keeps its closing order, its hold and what it built. One that was not caught up is not caught up again before its relink.
     - ``dr29_restore_in_close`` (top level, passes at seed 55). Two restores of other symbols, each as of ``N`` 8 below an ``expected`` read shortly before, go out between the ``VERDICT`` record at which symbol 0 caught up and its ``SYM_COMMIT`` record, which follows 39 counted cycles after the ``VERDICT`` against a limit of 116. Whether each restore moved the scan pointer back is not visible at the ports, and the test was not run on the design before the fix. The speculation model, configuration 2, checks the finish bound across such a restore and reaches that case (``make model``).
   * - DR-30
     - The arbiter checks the window against the commit point before a snapshot record reaches the speculation controller. A frame dispatched just after a restore as of ``N`` near ``C - 8,191`` overwrites replay rows that the rescan from ``N + 1`` still needs.
     - data corruption
     - From the dispatch of a snapshot frame the arbiter holds its window limit at ``N + 8193`` until ``sfh_spc`` reports on ``spc_taken`` that it has taken the frame's ``FRAME_END``. The controller's own base then shows the restore, or its absence when the records were ignored or late. A frame over the held limit waits for the end of the hold instead of being dropped, so a record that does not restore drops nothing. No hold is taken for ``N`` equal to 2^64 - 1, and since DR-86 the hold does not depend on ``expected`` (arbiter chapter, section "Snapshot hold").
     - ``dr30_ignored_snapshot_hold`` (default top level, seed 49) passes: no line A frame is dropped and no ``LOST`` record goes out after the ignored snapshot. ``dr30_restore_near_window`` (seed 46), ``dr42_snapshot_last_number`` (seed 60), ``snapshot_restore`` (seed 27) and ``spc_snapshot_far_ahead`` (seed 52) pass. ``dr30_restore_behind_stall`` (seed 80) holds the record stream at 2% while eight line A frames back the message path up, sends the snapshot frame, and resumes line A at full rate, for restores 8,191, 8,190 and 8,000 below ``expected``. Only at the second restore is a line A frame decided while the restore record is on its way, so the test fails its reach check for the other two and is a listed known failure. Committed state equals the model and no checker fires. On a copy of this RTL without the snapshot hold the same test reaches a line A decision at the second and third restores, and there too no checker fires and committed state equals the model, so the fault still has no failing test. The rescan reads up to four rows ahead of its decisions, and the reach check counts decisions, while a decided frame can wait for the output queue and be dispatched only after the restore. Showing the fault needs more rows dispatched behind the snapshot frame, before its restore, than the rescan has read when they are written, which this stimulus does not produce. ``dr30_restore_reach`` (default top level, seed 80) makes the three restores after eight line A frames at a 2% record stream, and resumes line A at each snapshot dispatch in frames of one message, which fit below ``N + 8193``. A line A frame is decided while the restore record is on its way at 8,190 and 8,000 below ``expected``. At 8,191 it is not, because every symbol is still stale, the record path is empty and the restore follows the dispatch by 12 cycles. The test is a listed known failure. Committed state equals the model and no checker fires. The ``sfh_spc`` bound checker asserts that while a gap, a scan or a walk is open no row is written at or above the controller's window base + 8,192. Open.
   * - DR-31
     - The decision stage of ``sfh_spc`` reads the 4,096-way state multiplexer and the pointer RAM, makes several 64-bit sequence compares and writes back in one cycle, which will not meet 2,560 ps once buffered.
     - missed clock
     - The state bits and the chain pointers are read a stage ahead with the write in flight forwarded, and the 64-bit compares are narrow compares against registered offsets (see DR-41 to DR-43).
     - The whole default top-level list passes (47 tests, ``make test-top-default``), among them ``replay_rate``, ``replay_rate_one_chain``, ``busy_symbol_walk``, ``dr08_walk_live``, ``walk_then_new_gap``, ``random_skew``, ``pending_hedge_load``, ``lineb_loss`` and ``lineb_lag_sweep``. ``make lint`` passes in the three builds, and so do the lists of the ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds and the comparison of committed records (``make test-top``). Out of context, buffered and sized, ``sfh_spc`` meets 2,560 ps at the slow corner by 2.7 ps, where the single-cycle decision stage failed by 290.5 ps with 941 failing endpoints (``make syn-units-default``, see the synthesis document)
   * - DR-32
     - Sixteen descriptors did not hold a B-wait hold of minimum-size frames at line rate with the other line idle, so frames were dropped for FIFO overflow.
     - lost frames
     - Each line FIFO holds 256 descriptors in a RAM and 1,024 words, enough for the largest ``BWAIT`` plus two maximum frames of shortest frames at line rate.
     - ``bwait_hold_min_frames`` (passes). It used to drop frame 10, which at its seed is a heartbeat and takes no sequence number, so no gap opened. It now drops the first frame from 10 on that carries a message, found on a dry run of the venue with the same seed and settings.
   * - DR-33
     - ``dt`` was taken modulo 2^32, so a symbol quiet for more than 2^32 ticks got a small ``dt`` and almost no decay. A replay row holds only tick bits 31:0, and completing it from the last tick of its symbol gave too low a tick for a replayed message after a quiet spell of 2^32 ticks or more, so the next message of the symbol decayed fully where the specification blends.
     - wrong fair value
     - The tick and the last tick are 64 bits in ``sfh_fv``, and ``dt`` is taken in two 32-bit halves. Every replayed row is completed as the tick nearest the newest whole tick issued, within ``2^31`` either side, whatever the last tick of its symbol. The interface specification (section "Decay") makes a message replayed within ``2^31`` ticks of the newest tick an operating condition and gives it as a bound on ``TS_SHIFT``. The venue's default idle steps are at most 2^22 ns, and the longer quiet spells of the top-level tests come only from the ``time_jump`` knob while no gap is open.
     - ``make unit-fv`` (every replayed row completed from the newest whole tick, with rows exact after more than 2^32 quiet ticks), ``tick_wrap`` and ``lineb_loss`` (no replay), and the replayed cases ``dr08_walk_live``, ``multi_gap``, ``walk_then_new_gap``, ``random_skew``, ``busy_symbol_walk``, ``dr02_reverse_fill``, ``dr10_restore_in_gap``, ``replay_rate``, ``timeout_retry``, ``corruption_campaign`` and ``undo_after_scan_pop``, which pass in ``make test-top-default``. ``backpressure_replay`` shows no fair-value error but still fails for the reason listed as a known failure. No top-level test has a symbol quiet for more than 2^32 ticks whose next message is replayed.
   * - DR-34
     - The request register always served the lowest pending gap entry, so the upper part of a split gap waited behind the retries of lower entries.
     - missed bound
     - Requests are served round robin, and each entry's first request and retry go out within a stated wait. The upper part of a split takes over its parent's pending retry, so its wait counts from the split.
     - ``split_gap_lower_silent`` (passes), request-wait proof ``f_sched_due`` by k-induction (``make formal``)
   * - DR-35
     - Suppressed hedge decisions were evaluated again only in idle cycles of the hedge gate, so under full-rate traffic a symbol with a pending decision and no new message could wait forever.
     - hedge withheld
     - The pending walk has one gate slot in 16, with a round-robin group pick over registered summaries, which bounds the wait after the gate opens.
     - ``pending_hedge_load`` (passes)
   * - DR-36
     - ``pready`` was high while the block was in reset, so an APB write in reset completed on the bus and was lost.
     - lost register write
     - ``pready`` is low in reset and in the first cycle after it, and no register or table write is taken before the second cycle. A transfer held over the release is decoded again in the first cycle and completes in the second.
     - ``apb_in_reset`` and ``reset_first_cycle`` (pass), and the output checker's ``apb_wait_in_reset`` and ``apb_wait_after_reset`` in every top-level test
   * - DR-37
     - The pending walk of ``sfh_out`` picked, decoded and cleared over 4,096 bits in the cycle of the gate decision.
     - missed clock
     - Set, clear and group clear of the pending walk are registered and land a cycle later, with the pending bits forwarded to the pick.
     - Out of context, buffered and sized, ``sfh_out`` with the single-cycle walk met 2,560 ps by 664 ps (``make syn-units-default``, RTL of commit 56b9a1b). The registered walk has not been timed.
   * - DR-38
     - Without speculation, the scan that applies logged messages after a fill could chase ``expected`` for as long as steady traffic lasted.
     - hang
     - Once the scan is within 16 of ``expected``, the first message of the next frame waits at the input until the scan has ended, at most 24 decision cycles plus stalls.
     - ``make test-top-no_spec`` (bound asserted in the checker)
   * - DR-39
     - A gap is filled from the recovery stream while a later gap is open, and the later gap is then declared lost. Only the last gap to close sends a ``COMMIT`` record, so the scoreboard kept the filled gap open and flagged the hedges of restored symbols after the ``LOST`` record, as hedges during a gap (``fill_below_snapshot``) or, once the entry was reused, inside a gate window opened by the filled gap (``snapshot_before_loss``). The block had no gap open then. In ``snapshot_before_loss``, ``REQ_TIMEOUT`` is lowered from 12,000 to 1,500 after a request was accepted, and ``a_progress_life`` applied the new value to a life the arbiter had correctly loaded with the old one.
     - false failure in the testbench
     - No RTL change. At a ``LOST`` record the scoreboard also ends every gap whose whole range came in good frames after its first request. ``a_progress_life`` takes the highest ``REQ_TIMEOUT`` since the first acceptance, and the interface states that a request is timed with the value at its acceptance.
     - ``fill_below_snapshot`` and ``snapshot_before_loss`` (pass in all three builds)
   * - DR-40
     - With a range dropped for want of a fifth gap entry, ``fifth_gap_dropped`` saw a ``COMMIT`` record at 89, the first sequence number of the dropped range (89 to 103), and took it for a commit before ``expected`` had passed the range. The range was held in B-wait when the last of the four gaps closed, so the speculation controller saw no gap open. The test passed while its ``BWAIT`` was 150 cycles, which made the range real before the last fill. It has failed since it runs with the reset ``BWAIT`` of 470 cycles, before the arbiter changes that were suspected. Without speculation a second fault remained. With seed 37 the last gap closed at cycle 20,302 (``COMMIT`` record at 512) and the pending walk started 32 cycles later, while the scan still applied the logged messages of symbol 2, which was poisoned. The walk found the symbol not clean and dropped it. The scan ended later and made symbol 2 clean without a record, and no later record or gap started another walk, so its pending decision was never evaluated and the run ended with symbol 2 further from its last hedge than its band.
     - none (test error)
     - No design change. A ``COMMIT`` record at the first sequence number of the range commits only what lies below it, and ``gap_active`` keeps hedges off. The test now fails on a ``COMMIT`` record above the first sequence number of the range and not beyond its end, and on a message of the range recorded after the first ``COMMIT`` record beyond it. The hedge gate of ``sfh_out`` walks the pending bits again when the walks-pending status falls at the end of a scan, and in the cycle after a decision is suppressed while no scan runs and no gap is active, because a suppressed decision of the scan can reach the gate after the scan has ended.
     - ``fifth_gap_dropped`` (passes in all three builds with the gate change)
   * - DR-41
     - An input item held in the input register, for an empty slot for a host table write, for ``out_accept`` or behind the closing walk of its own symbol, was decided with chain pointers read for the item then on the input, or read before the hold. With two speculative symbols drained at one message a cycle, a held message of symbol a was linked with b's head, so a's walk later applied b's rows. A message held while its symbol's walk ended at a new gap restored the old head, and the walk later applied an old row again.
     - data corruption
     - The input pointer RAM is read in every cycle for the item that the input register holds in the next cycle, so a held item reads its own pointers before every decision attempt. The write of the read cycle is forwarded with a registered select. The bound checker compares the pointers used by every input message, undo entry and replay candidate of a symbol with a chain against a copy of the pointer RAM.
     - ``spc_table_write_drain`` and ``spc_hold_during_close`` (top level, pass), ``dr41_held_input`` (speculation unit testbench, passes). ``dr41_closing_gap`` (speculation unit testbench, seed 15, passes) lets two busy symbols fall behind, opens a second gap with one post-gap frame and sends that frame's end only once every running walk has read its rows below the gap, so the walks close there and end at the new gap while a message of a closing symbol waits. One such message is linked, and every data check passes. ``make model`` passes with the read-ahead check of the speculation model, in which every clock compares each symbol's state bits and chain pointers with the next-state function of its read-ahead copy, including a held live message read again while other decisions run. The model does not check which symbol the copy is read for.
   * - DR-42
     - The registered offsets were 64-bit differences, so a snapshot record whose ``N`` lies 2^63 or more above the scan pointer read as far below it. The restore moved the scan pointer forward past ``C``, the scan never ended, and the arbiter dropped every frame once ``expected`` passed ``C + 8,192``.
     - hang
     - Offsets are 65-bit differences saturated to -4..3. The bound checker compares every narrow compare of the decision stage with the full-width compare it replaces.
     - ``spc_snapshot_far_ahead`` (top level, passes, a stale symbol restored as of ``expected`` + 2^63 + 5 near 1,000,000). The specification now takes ``N + 1`` without wrapping, so the third late rule never rejects a snapshot as of 2^64 - 1 (section Snapshots), and the reference model follows. ``dr42_snapshot_last_number`` (top level, passes at seed 60) restores a stale symbol as of 2^64 - 1 with no gap open. ``LATE_SNAPS`` is unchanged by that snapshot, the symbol's later messages produce no record, and the other symbols keep committing. The bound checker takes ``N + 1`` in 65 bits in its late and scan-back references, in its check of the scan pointer after a restore and in its check against the lost intervals, as the decision stage does.
   * - DR-43
     - The chapter stated that the decision stage compares nothing wider than 3 bits. The finish step (chain tail against the slot it carries) and the undo entry (head against the rejected frame) compare 13 bits on the pointer RAM output in the decision cycle. The closing hold would hang if its symbol compare were moved into the read-ahead stage with the present closing flags, because a held message can wait for the ``FRAME_END`` queued behind it.
     - missed clock
     - The chapter lists the three compares that stay in the decision stage. The closing hold compares the symbol in the input register with the symbols of the closing contexts, both registers, in the decision cycle. The path from the pointer RAM through the forward select and the 13-bit compare into the state flops remains in one cycle.
     - The closing hold with its compare in the decision cycle passes ``spc_hold_during_close``, ``walk_close_latency`` and ``walk_finish_after_stall`` (default top level). Out of context, buffered and sized, ``sfh_spc`` meets the clock by 2.7 ps, and its worst path is the oldest-gap search into ``beyond_q``, not these compares
   * - DR-44
     - The beyond bit of a replay candidate compared its sequence number with the start of the oldest open gap, which ``sfh_spc_mirror`` found by walking the four gap starts in turn with a 64-bit compare and select each. Out of context ``sfh_spc`` met the clock by 2.7 ps on this path (0.3 ps in the ``SFH_NO_SPEC`` build), 62 to 67 cells from ``gap_first_q`` to ``u_ahead/beyond_q``, with no wire delay, so it would fail after placement.
     - missed clock
     - The next and the kept candidate are each compared with every open gap start at once and the results are ORed, and an all-ones sequence counts as beyond when no gap is open. The registered oldest start, which limits the scan, is formed from the pairwise compares of the gap starts. The bound checker compares the beyond bit and the registered start with a walk through the gaps in turn in every cycle.
     - The checker's two comparisons hold in every run of ``make unit-spc`` and of the top-level tests run on this design. ``sfh_spc`` was not synthesized again (``make syn-units-default``), so the depth of the new path is not measured by a make target.
   * - DR-45
     - From the row register of the chase link store (``rrow_q`` of ``u_chase``) to ``p1_seq_q`` and ``crow_seq_q``, the path ran through the wrapper's row and lane multiplexers, a 13-bit compare of the returned link with the row it was read for, which chose the upper 51 bits of the next row's sequence number, and the read-stage multiplexers. Out of context it had 80.5 to 121.2 ps of slack at 53 to 57 cells, which will not survive placement. The read enables of the link store and of both replay banks also waited for the range compares.
     - missed clock
     - The chase copy of the link store is one bit wider. The bit says whether the link points to a higher slot and is computed from the slot and the link when the link is written, so a bit of the RAM output chooses the upper sequence bits. The link store and the banks are read whenever a walk row wins the read stage, and the range compares and the bank-conflict bit qualify only the read stage's valid bit and the context update. A chain still advances one row per cycle.
     - ``replay_rate`` and ``busy_symbol_walk`` (pass) and ``replay_rate_one_chain`` (0.761 ``REPLAY`` records per cycle, limit 0.6) at the top level, ``spc_replay_rate`` and ``spc_replay_chain`` of the speculation unit testbench (pass). ``sfh_spc`` was not synthesized again (``make syn-units-default``).
   * - DR-50
     - A cut-through frame whose messages are all no-ops never marks itself active in ``sfh_spc``, so the scan can end inside it, against the chapter's rule that the scan ends only while no cut-through frame is active.
     - none found
     - None. Such a frame links no row, so nothing of it is left for the scan.
     - ``noop_cut_bad`` (speculation unit testbench, seed 16, passes) sends 16 bad all-no-op cut-through frames, each followed by its good copy, 11 with no gap, scan or walk and 5 just after the last gap closed while the scan ran. The scan ended inside 4 of them, and every record and final symbol state matches the reference model. A real gap cannot be open under a cut-through frame, and a gap in B-wait is not seen by ``sfh_spc``. ``noop_frame_bad_fcs`` (top level, seed 50, passes in the default, ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds) sends frames of unknown-type and unknown-locator messages whose line A copy has a bad FCS: with no gap, two in a row, right after the recovery stream closed the last gap while walks or the scan ran, right after line B closed a gap in B-wait, held behind a gap in B-wait, and cut-through just before a line A loss. Each cut-through copy ends with one bad ``VERDICT`` and no message record. Records, committed state and the ``BAD_FCS``, ``UNKNOWN_TYPE``, ``UNKNOWN_LOC`` and ``MESSAGES`` counters equal the model.
   * - DR-60
     - The splitter closed a frame cut short at its ``FRAME_END`` at the end of the last word received. Bytes past ``frm_bytes`` of that word are stale, and the walker read them as further messages of the frame (zero-length messages with the next indices in the unit testbench). The arbiter sends whole words before a cut, so no top-level input reaches the stale bytes, and no test reached the close path at all.
     - latent data corruption
     - The splitter keeps the position after the last byte received and closes the frame there.
     - ``make unit-msx`` (frames cut inside a message, inside a length prefix, at a word boundary and at a message boundary, each followed by a whole frame). It fails on the previous RTL at the cut inside a length prefix and passes.
   * - DR-61
     - Line A at full rate while a walk holds the window base. Every frame beyond four gaps is dropped by the window limit, and the gaps leave B-wait one after the other. The arbiter moves ``expected`` to the end of each gap as it becomes real, but ``sfh_spc`` takes its copy of ``expected`` only from a frame end, so the copy stayed at the first gap (8,486 against 8,608). A fill at ``C`` then moved ``C`` above the copy. Had every gap closed before the next frame, the ``COMMIT`` record would have carried the old value and ``C`` would have been set back to it (found by reading the RTL, not run).
     - wrong record
     - A ``GAP_SET`` marker of a gap that becomes real raises the copy of ``expected`` to the gap's end. In the build without speculation, where ``T`` is ``expected``, the scan-end offset counts as stale in the cycle after such a marker. The marker carries the gap's length in 48 bits, so the copy is raised to the gap's end for any gap shorter than 2^48.
     - ``dr28_walk_window`` (default top level, seed 47) reaches the case. Without the fix it stops at the bound checker with ``C`` at 8,487 against a copy of ``expected`` at 8,486. With the fix, ``make unit-spc`` passes (18 runs), and so do ``dr42_snapshot_last_number``, ``snapshot_restore``, ``spc_snapshot_far_ahead``, ``dr05_snapshot_after_live``, ``dr10_restore_in_gap``, ``retrans_mid_snapshot``, ``snapshot_before_loss``, ``fill_below_snapshot`` and ``give_up_cleanly`` (default top level). With the fix the default list passes but for two listed failures, the ``SFH_NO_SPEC`` list (33 tests) and the ``SFH_NO_LINEB`` list (35 tests) pass, and ``dr28_walk_window`` runs past this case and fails later on committed values (see DR-28).
   * - DR-70
     - ``backpressure_replay`` at seed 44 stopped at cycle 28,587 on ``a_frm_hold`` of the splitter's checker. With the record stream stalled, the ``FRAME_END`` of a recovery frame waited on the frame path after its last word had been taken, and the arbiter dispatched the next line A frame, which it may do once no word is queued. ``frm_line`` then changed under the held marker. The interface defines ``frm_line`` with words only, and ``a_frm_stable`` of the arbiter's checker allows the change, but ``a_frm_hold`` required ``frm_line`` held under markers too, and the splitter stored ``frm_line`` with each marker. No unit reads the line of a marker item, so no output was affected.
     - checker fault
     - ``a_frm_hold`` holds ``frm_line`` only under a word, as the arbiter's checker does. The splitter stores no line with a marker, and a marker item carries line 0.
     - ``backpressure_replay`` passes at seeds 44, 45 and 46 in the default and the ``SFH_NO_LINEB`` build. ``make unit-msx`` passes. The splitter unit testbench drives ``frm_line`` at zero, so the change of ``frm_line`` under a held marker is reached only at the top level.
   * - DR-71
     - While the record stream is stalled, a ``COMMIT`` record can reach the scoreboard after the first request of a gap that opened after the flip. In ``backpressure_replay`` at seed 45 the request for 1035 + 9 was seen at cycle 26,349 and the ``COMMIT`` at 1035 at cycle 28,181. The scoreboard closed every gap at a ``COMMIT`` record, and then failed the ``SPECULATIVE`` records of the new gap as having no gap request.
     - testbench fault
     - A ``COMMIT`` record closes only the gaps that start below its sequence, which is ``expected`` at the flip. A gap left open starts a new gate window at its first request.
     - ``backpressure_replay`` passes in the default build at seed 45, which failed on this check before.
   * - DR-73
     - Out of context ``sfh_spc`` met the clock by 33.7 ps after buffering and sizing (``make syn-units-default``). Its worst path, 57 cells, ran from the row register of the chase link store (``rrow_q`` of ``u_chase``) through the range compares, the read-stage choice of the context and the row multiplexer indexed by that choice into ``crow_seq_q``. A second path of 48 cells ran from ``out_accept`` (input delay 768 ps) to the chip enables of both replay banks, because the live row write and a flush decided from ``out_accept`` formed the scan request, which chose between the scan and the other walk contexts ahead of the read enables.
     - missed clock
     - The read stage chooses its context from flops alone, and the scan request only gates the other contexts after the choice. The read enables and addresses of the link store and of both banks come from that choice and from a scan readiness taken from flops, so ``out_accept`` reaches a bank's chip enable only through the live row write at the last gate. A read that is then stopped is made anyway and dropped by the read stage's valid bit. The range compares and the bank-conflict bit of a returned link form one term, and each context loads its last row read from its own next-slot register or the link store output through one 2:1 multiplexer.
     - ``make unit-spc`` (18 tests pass). At the top level (default build) ``replay_rate``, ``replay_rate_one_chain``, ``busy_symbol_walk``, ``walk_close_latency``, ``walk_finish_after_stall``, ``spc_hold_during_close``, ``dr08_walk_live``, ``walk_then_new_gap``, ``undo_after_scan_pop``, ``dr29_restore_in_close``, ``random_skew``, ``smoke``, ``random_a`` and ``snapshot_restore`` pass at their seeds in ``dv/tests.mk``, with the same replay rate (0.761 ``REPLAY`` records per cycle, limit 0.6) and the same walk finish (24 cycles, limit 116) as before. Out of context (``make syn-units-tagged``, the flow of ``make syn-units-default`` on this RTL) ``sfh_spc`` meets the clock by 76.1 ps after buffering and sizing with no failing endpoint (425,525 cells, 99 macros). No path from ``out_accept`` to a bank chip enable is among the ten worst, and the worst ``out_accept`` path ends at ``u_ahead/r_off_q`` (40 cells, 83.7 ps). The aim of 250 ps and 40 cells is not met. The worst path still runs from ``rrow_q`` of ``u_chase`` to ``crow_seq_q`` (56 cells), now through the 51-bit increment of the upper sequence bits, into which synthesis folded the higher-slot bit as the carry input. The ``SFH_NO_SPEC`` build was not timed. Later the walk kept that increment in a register of its own and the read-ahead stage chose the candidate offset after its flops: on the RTL of commit a4e87bb ``sfh_spc`` meets the clock by 351.0 ps at 42 cells, and by 214.9 ps in ``SFH_NO_SPEC`` (synthesis chapter, Synthesis).
   * - DR-74
     - A pending decision was issued as soon as ``sfh_spc`` answered the clean query, while records that ``sfh_spc`` had issued for the symbol before it became clean were still in the fair-value pipeline or the decision queue, and the walk also took the gate slot ahead of them. After a lost gap and a snapshot (``hedge_restore_voided``) the restored symbols hedged with a voided ``SPECULATIVE`` value, or with their value from before the ``LOST`` record, about 10 cycles before their ``RESTORE`` records. With two gaps answered by one recovery frame (``hedge_fill_at_commit``) a symbol with a fill in the second gap hedged with its ``SPECULATIVE`` value before its fill, ``REPLAY`` and ``SYM_COMMIT`` records, and afterwards hedged back to an older value.
     - wrong hedge
     - The gate follows the items that ``sfh_spc`` issues to ``sfh_fv`` (``fvi_valid``, ``fvi_kind`` and ``fvi_sym``, wired from the top level). A picked symbol is issued from W2 only when none of its items of the last 19 cycles is on its way, no value record of it is pushed in that cycle, and its newest queued record, known from a 4,096-entry table of push counts, has left the decision queue. Otherwise its walk bit is set again while it is still pending. The interface specification (Hedge gate, Pending decisions) states that the gate opens only after the symbol's earlier records, and that the reference survives ``LOST`` and ``SESSION`` records and restores. The bound checker asserts the item-to-record latency and, from its own count of queued records per symbol, that no pending decision is issued ahead of one.
     - ``hedge_restore_voided`` (seed 80), whose snapshot arrives in frames of three records while the feed goes on, fails on the RTL before the fix at seeds 80, 81 and 82 (at seed 80 symbol 0 hedges at cycle 15,152 with a value it never committed) and passes with it at the same seeds. ``hedge_fill_at_commit`` (seed 2) fails before the fix (symbol 1 hedges at cycle 16,508 with its value of sequence 197, older than 232 made final by the ``COMMIT`` record) and passes with it. Every hedge of these runs matches the scoreboard's committed values. With the fix ``fill_commit_latency`` (seed 22) measures 10 cycles from the last fill record to the first hedge, as before, and ``pending_hedge_load`` (seed 45) hedges the quiet symbol 15 cycles after the ``COMMIT`` record. ``hedge_waits_verdict``, ``busy_symbol_walk``, ``backpressure_replay``, ``fifth_gap_dropped``, ``snapshot_restore``, ``give_up_cleanly`` and ``lineb_loss`` pass at their seeds in ``dv/tests.mk``, and ``fifth_gap_dropped``, ``snapshot_restore`` and ``give_up_cleanly`` also in the ``SFH_NO_SPEC`` build.
   * - DR-75
     - The gate wrote ``last`` from every value record in stream order. For a speculative symbol the scan sends ``COMMITTED`` records of older messages after the ``SPECULATIVE`` records of newer ones. With two gaps answered one after the other, the fill of the first gap scanned a symbol's messages from before its newer ``SPECULATIVE`` records, the fill of the second flipped it, and the flip evaluated it with the value of its last scanned message. The symbol was then left outside its band with no hedge.
     - wrong hedge
     - Each hysteresis entry keeps the low 16 bits of the sequence number of the record that wrote ``last``, and each symbol a flag that a ``SPECULATIVE`` record sets and the ``COMMIT`` record clears for all symbols. While the flag is set, a record older than the tag, compared as a serial number, leaves ``last`` alone. ``RESTORE`` and ``CORRECTION`` records write it regardless. The interface specification (Hedge gate) names the committed fair value as the value of a pending decision. The bound checker asserts that a record evaluated on arrival is never older than ``last``.
     - ``hedge_flip_after_scan`` (seed 82, default top level) passes with the fix, with symbols 1, 3, 5 and 6 reaching the case, and its zero band makes every symbol end with its last hedge at its committed value. Before the fix it fails (symbol 1 hedges at cycle 22,239 with 0x3816bb30, its scan value of sequence 1,088, where the flip committed sequence 1,131, and ends outside its band with no further hedge). The neighbours of DR-74 pass with this fix in place.
   * - DR-76
     - A gap of about 150 messages is answered one message per recovery frame in random order. The first fills from its middle split it until the four entries are in use, and every later fill that would split a part again is dropped and counted in ``NO_ENTRY``. Each retry asks for the parts again and meets the same, so the gap is declared lost although every message was sent three times. Per-interval bookkeeping cannot describe the holes, which can reach half the gap.
     - lost data
     - A fill of the middle of a gap with no free entry, or of an entry that already holds one, is delivered, and its rows are set in a map of 8,192 delivered bits (one per replay row). A gap open clears the rows of its range, so the map needs no clear at a session change. When a fill moves the first of an entry that holds delivered rows, the first moves to the next clear row in the same cycle, found through per-word "not full" flags, and the rows passed are cleared. The gap then closes as soon as the last missing message passes, so the resume target and the timeout bound are unchanged. A fill frame that reaches such an entry is decided in parts. Each part is found by three searches of the map, over two registered stages each, and holds no delivered row, and the frame stays at the head of its line, not popped, until its last part has been dispatched, so no message is delivered twice. One case is left open. The map trusts every open gap to lie within 8,192 numbers of the others, which a gap opened far beyond the oldest real gap breaks until the next frame beyond ``expected`` is decided (see the arbiter unit description, Delivered map).
     - ``fill_out_of_order`` (passes at seed 1 with no ``LOST`` record). ``fill_straddle_delivered`` and ``fill_straddle_lineb`` (seed 1, all three builds, the second not in ``SFH_NO_LINEB``) answer with frames of 2 to 6 messages from random starts, 22 of them straddling delivered messages. On the RTL that kept only an entry's first message they failed with two ``LOST`` records and ``NO_ENTRY`` 37, and with fills in parts they pass with one request and no ``LOST`` record. The bounded proofs ``order``, ``dup``, ``lost`` and ``progress`` of ``make formal`` pass with the map and the parts.
   * - DR-77
     - Software sets ``CTRL.INIT_STALE`` together with ``ENABLE`` after ``STATUS.SWEEP_DONE``, and ``CTRL`` reads back 0x5. ``sfh_spc`` sampled ``cfg_init_stale`` only in the cycle the sweep ended, so every symbol stayed clean. From the first frame on, ``COMMITTED`` and ``PROVISIONAL`` records went out for every symbol and hedges could fire, in all three builds.
     - wrong record
     - ``sfh_spc`` samples ``cfg_init_stale`` in the cycle the first item after reset is loaded, and every symbol becomes stale in that cycle. The state read of that item sees the stale state through the next-state function.
     - ``init_stale_after_sweep`` (seed 83) passes in the default, ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds: no record of a symbol before the snapshot restores it, 79 ``VERDICT`` records, 3 symbols restored and resumed. ``smoke`` passes in all three builds and ``reset_first_cycle`` in the default build.
   * - DR-78
     - With ``m_gap_tready`` low from reset, ``BWAIT`` 20, ``REQ_TIMEOUT`` 500 and ``RETRY_LIMIT`` 1, the first request of a gap is offered and held. ``sfh_arb_req`` started the life counter only at the acceptance of that request, so the gap was never declared lost and hedging stayed suppressed until the window limit ended it. The interface specification did not say from when the life counts while the first request is not accepted.
     - missed bound
     - The life counter is loaded when B-wait ends and again when the first request is accepted, and it runs while the entry is real. The interface specification (Gaps, Gap requests) counts the bound from the end of B-wait until the first request is accepted. ``f_sched_life`` and ``a_progress_life`` count the age the same way, and the scheduler harness leaves ``m_gap_tready`` free for every property but ``f_sched_due``.
     - ``gap_sink_never_ready`` (seed 84) passes in all three builds, with the ``LOST`` record 1,046 cycles after the request was offered against the limit of 1,064. ``cover_life_limit``, ``split_gap_lower_silent`` and ``smoke`` pass in the default build. The ``sched`` prove, prove_timed and cover runs of ``make formal`` pass. A bmc of the scheduler harness on a copy of the previous ``sfh_arb_req`` fails at step 4 on ``f_inv_life``. At a load average of 35 the ``progress`` runs of ``make formal`` did not end within their guard of 600 s. Run alone with ``sby``, the ``progress`` bmc passes to depth 24 in 1,206 s of wall time. The ``progress`` cover reached its give-up, dropped, split and retry statements at the steps given in the formal proofs chapter before the guard, and not the freeze run.
   * - DR-79
     - Lines A and B carry the same frames, B 150 cycles behind. Line A's copy of a frame with one message of an unknown type and one with a locator not in the table has a bad FCS and goes cut-through. ``sfh_msx_ext`` and ``sfh_sym`` counted when the message passed, before the verdict, so line A counted ``UNKNOWN_TYPE`` 1 and ``UNKNOWN_LOC`` 1 and line B counted them again. ``MESSAGES`` counted the bad frame's messages on line A in the same way.
     - wrong counter
     - Items of class ``PROV`` are counted in frame registers and added to the line's counters only after a good verdict, one per cycle in which the line has nothing else to count. No message of a bad cut-through frame is counted in ``MESSAGES``, ``UNKNOWN_TYPE`` or ``UNKNOWN_LOC`` (interface specification, Drop rules and Counters).
     - ``unknown_in_bad_cut`` (seed 85) passes in the default and ``SFH_NO_SPEC`` builds (line A 0 and 0, line B 1 and 1). ``bad_fcs_cut``, ``dr06_bad_locator``, ``locators_under_traffic`` and ``make unit-msx`` pass.
   * - DR-80
     - A session that starts above 8,192 had the frame after its first frame dropped on line A, requested and filled, with hedging suppressed meanwhile, and the same happened at a session change to a higher number. The arbiter took its window limit from ``spc_commit``, which holds 0 or the last session's value until ``sfh_spc`` has taken the session's first frame.
     - lost frames, hedging held off
     - From the dispatch of a session's first frame the arbiter holds its window limit at that frame's first sequence number + 8,192 until ``sfh_spc`` has taken the frame (arbiter chapter, section "Session hold").
     - ``session_start_high`` (default top level, seed 81) passes: the session starts at 435,245 with two line A frames back to back, with no gap request and ``DROPPED`` 0. ``session_change_no_gap`` (seed 36) and ``session_reset_in_gap`` (seed 35) pass. The test was not run here on the RTL before the fix.
   * - DR-81
     - The frame that triggers the window limit was dropped and its range requested again. The arbiter declared the oldest gap lost for it and decided it again a few cycles later, while ``spc_commit`` did not yet show the lost report, so the frame was over the limit and dropped.
     - lost frames
     - A frame over the limit waits while a lost report is declared but not issued, or issued and not yet shown on the base. ``sfh_spc`` tells the arbiter of every lost report once ``C`` no longer jumps because of it, that is once the scan the report started has ended, at once when a gap is still open or the scan has rows left (speculation controller chapter, section "Markers"). The frame is then decided against the base that results.
     - ``window_trigger_frame`` (default top level, seed 82) passes: the frame from 8,961 to 9,281 passes 9,222, the gap 1,030 to 1,034 is the only ``LOST`` record and the only request, and line A ``DROPPED`` is 0. ``overflow_two_gaps`` (seed 34) and ``fifth_gap_dropped`` (seed 37) pass. The test was not run here on the RTL before the fix. It passes in the ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds as well (32,707 cycles, line A ``DROPPED`` 0, one request). In the ``SFH_NO_SPEC`` build the scan after the loss used to run to ``expected`` over rows of stale symbols, and the loss was told at once because the scan had rows left, so the frame was decided against 1,035 + 8,192 and dropped. The scan end of that build now follows ``expected`` only while a symbol is poisoned or restoring (speculation controller chapter, section "Build without speculation"), and a lost interval sets the scan end to ``C`` in the default build. The bound checkers assert that flag against the symbol states, and that a frame is dropped for the window only with no hold, no lost entry and no lost report on its way.
   * - DR-82
     - Within 8,192 of 2^64 every gap was declared lost about 32 cycles after its request, and every symbol became stale, because the gap limit (first + 8,192), the window limit (base + 8,192) and the snapshot limit wrapped to small values.
     - lost frames, stale symbols
     - Every limit sum in the arbiter is taken one bit wider and saturates at 2^64 - 1, so a limit past 2^64 can never be passed. The test for a snapshot frame late by rule 3 is made the same way.
     - ``window_near_top`` (default top level, seed 83) passes: a session ending at 2^64 - 1 has its loss requested and filled with no ``LOST`` record. It passes in the ``SFH_NO_SPEC`` build as well, and so does ``session_start_high``. The test was not run here on the RTL before the fix.
   * - DR-83
     - Line A only. With no gap open and ``C`` equal to ``expected``, both lines lose 9,028 messages, and line A goes on beyond them. The window check of a frame beyond ``expected`` dropped every such frame whose end lay past ``C + 8192`` while no real gap was over its own limit. The frame's own gap was never among the gaps the limit can declare lost, and nothing held the base below ``C``, so every later frame of the session was dropped and ``expected`` never moved again.
     - lost frames, stalled session
     - A frame beyond ``expected`` that is over the window limit is dropped only while a scan or a walk holds the base below ``C``. Otherwise it opens its own gap, which the limit declares lost when the gap leaves B-wait, and the frame is then delivered (interface specification, Window limit and gap entries).
     - ``window_jump_no_gap`` (seed 86) fails on the RTL before the fix (``EXPECTED`` stays 51,784 against 61,884 at the end of the feed, line A ``DROPPED`` 30) and passes in the default, ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds: one request, one ``LOST`` record over the 9,028 messages, ``WINDOW`` 1, ``EXPECTED`` reaches 61,884. ``dr28_walk_window``, ``dr28_walk_window_long``, ``window_trigger_frame`` and ``dr30_ignored_snapshot_hold`` pass.
   * - DR-84
     - Line A only. Gap 1 (5 messages) is requested and never answered. Line A reaches 8,100 above it, loses 200 messages and sends frame F, which ends past gap 1's first number + 8,192. F opened its gap below it first, and gap 1 was declared lost only at F's decision after B-wait. The recovery frames of the new gap's upper half, which hold only fills, were passed on with no window check meanwhile and written over replay rows that gap 1's scan still had to read.
     - overwritten replay rows, wrong committed values
     - A frame beyond ``expected`` declares the real gaps it passes by more than 8,192 lost before it opens its own gap, so no gap opens more than 8,192 above an open gap. A frame that keeps only fills is held to the window limit as well, and waits or is dropped when it ends past it (interface specification, Window limit and gap entries).
     - ``window_gap_past_oldest`` (seed 87) stops on the RTL before the fix at the ``sfh_spc`` bound checker ("row 77040 written over row 68848, below the window base 68840") and passes in the default, ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds: gap 1 is the only ``LOST`` record, ``COMMIT`` and ``EXPECTED`` both end at 77,380, and the committed records of the default and ``SFH_NO_SPEC`` builds are equal.
   * - DR-85
     - Line A only. Gap 1 (20 messages) is requested and not answered while line A sends 8,080 messages beyond it. The recovery stream then carries gap 1 in one frame, and line A loses 200 messages and sends frame F, whose end lies past ``C + 8192`` and arrives up to 60 cycles after the fill. F was decided while ``sfh_spc`` was still applying the fill, so no walk showed in the hold and F opened its gap. The walks of the filled symbols then held the base at gap 1's end, and when F's gap left B-wait ``expected`` moved more than 8,192 above it, so a walk counted its head back from ``expected`` and took a row 8,192 too high.
     - wrong committed records, buffered messages never replayed
     - A frame over the window limit waits while a frame is on its way to ``sfh_spc`` and, with no real gap open, while ``C`` has not reached ``expected`` and no scan or walk holds the base, so it is decided against the base that results once the fill, its gap report and the scan that report starts have been applied (interface specification, Window limit and gap entries). The hold includes every pending walk, and in the ``SFH_NO_SPEC`` build the scan that has to end.
     - ``window_fill_in_flight`` (seed 88) stops on the RTL before the fix at the ``sfh_spc`` bound checker ("expected 50710 more than 8,192 above the walk bound 42430") in the default and ``SFH_NO_LINEB`` builds, at seeds 88 to 97, and passes after it in all three builds and at those seeds: F is dropped, its range is requested again as a gap and filled, no ``LOST`` record, and every ``COMMITTED`` and ``REPLAY`` record carries a message the model commits. The committed records of the default and ``SFH_NO_SPEC`` builds are equal. The arbiter's checker asserts that a frame opens its gap over the window limit with no real gap only when no frame is on its way, ``C`` equals ``expected`` and no scan or walk holds the base, and it fires on the RTL before the fix.
   * - DR-86
     - Line A only. A gap G of 150 messages at g leaves B-wait and is requested while the frame F behind it is dropped under a restore scan, so ``expected`` lies 150 above the highest row written. A snapshot of symbol Y as of g - 8,190 then restores Y, because rule 3 compares with the highest row written, but the arbiter took no window hold for it, because its ``N + 8193`` lay below ``expected``. A fill of G right behind it was decided against the base from before the restore and wrote its rows over rows that Y's scan had still to read, and Y's later committed records were wrong.
     - data corruption
     - Every snapshot frame of the session holds the window base at ``N + 1`` until ``sfh_spc`` has decided its records, whatever ``expected`` is, so the fill waits and is then decided against the base the restore leaves (interface specification, Snapshots).
     - ``window_snapshot_band_real`` (seed 98) stops on the RTL before the fix at the ``sfh_spc`` bound checker ("row 86679 written over row 78487, below the window base 78487") and passes after it in the default, ``SFH_NO_SPEC`` and ``SFH_NO_LINEB`` builds, with equal committed records in the default and ``SFH_NO_SPEC`` builds. ``window_snapshot_band`` (the same input with the first snapshot 36 lower) stops at the same checker in all three builds before both fixes. With DR-87 in place its gap is declared lost at the end of B-wait instead, and the test passes in all three builds with that outcome, its ``LOST`` record following X's scan up to the gap.
   * - DR-87
     - Line A loses 8,600 messages with no gap open and nothing holding the window base, so the frame F behind them opens its gap past the window. During its B-wait a snapshot restores symbol X and line B delivers X's next messages in order, so X lags and walks. When B-wait ended the gap became real and ``expected`` moved more than 8,192 above the lowest row of the walk, whose link decoding counts back from ``expected``.
     - walk reads the wrong row
     - The end of B-wait checks the gap against the window again. While the scan or a walk holds the base below ``C`` and the gap's end lies past the base plus 8,192, the gap is declared lost as it leaves B-wait, with no request, once everything sent ahead has shown on the base. ``sfh_spc`` holds that ``LOST`` marker until the walks and the scan below it have applied their rows, so they commit first (interface specification, Window limit and gap entries).
     - ``window_gap_under_walk`` (seed 99) stops on the RTL before the fix at the ``sfh_spc`` bound checker ("expected 108880 more than 8,192 above the walk bound 100280") and passes after it in the default and ``SFH_NO_SPEC`` builds: one ``LOST`` record from 100,360 for 8,520, no request, ``WINDOW`` 1, and committed records equal to the model and between the two builds. New checker assertions tie the lost and the real outcome of the end of B-wait to the hold, and the mirror of ``expected`` in ``sfh_spc`` to the end of such a lost interval.
   * - DR-88
     - Line A loses 80,000 messages with no gap open, so the frame F behind them opens its gap past the window, and a walk holds the base when B-wait ends, so the gap is declared lost as it leaves B-wait. The ``GAP_SET`` marker carried the interval's length in 16 bits, saturated, so ``sfh_spc`` raised its copy of ``expected`` and ``C`` only 65,535 past the gap's first number, and the ``LOST`` record reported that length, while the arbiter's ``expected`` moved to the gap's end. With no real gap open the arbiter then waited for ``C`` to reach ``expected`` before deciding F, which lay past that ``C`` plus 8,192, so F was never delivered.
     - block stops, wrong record
     - The ``GAP_SET`` marker carries the length in bits 55:8, saturated at 2^48 - 1, and the ``LOST`` record carries it in value bits 47:0, as the interface specification gives for that record.
     - ``window_long_gap_under_walk`` (seed 100, default build) stops on the RTL before the fix at the ``sfh_arb`` bound checker ("sequence number 165895 below expected neither forwarded, open nor lost"), and with the checker's assertions non-fatal F is never delivered. After the fix it passes: one ``LOST`` record from 100,360 for 80,000, no request, F delivered. ``make unit-spc`` passes, with the speculation unit testbench's stand-in arbiter writing the wider field.
