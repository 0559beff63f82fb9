=============
Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show with a failing case. A second reading of the plan added DR-18 to DR-23. Each row gives the case, its severity, the fix now in the design, and the test or run that covers it. A row whose cover is "planned" has no passing test yet and is listed in the known issues of the README.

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
     - planned: ``snapshot_after_live`` (snapshots not built yet)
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
     - planned: ``snapshot_during_gap`` (snapshots not built yet)
   * - DR-11
     - At one beat per cycle a one-frame backlog took about 27 frames to clear, and a four-frame fill could not finish inside the window.
     - missed target
     - The FIFO read and splitter path is 128 bits wide.
     - planned: latency histogram after a hold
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
     - planned: ``locator_full_load``
   * - DR-17
     - The platform's 1R1W macro model is single-port unlike its Liberty and LEF views, and its RAM models OR write data into the old word.
     - wrong simulation
     - The project writes its own simulation models of the RAM wrappers and macros.
     - by construction: ``sfh_ram_sp``, ``sfh_ram_1r1w``
   * - DR-18
     - Gaps at 100 and 200 are open. 100 fills, 200 is declared lost, and every symbol turns stale. A snapshot of S as of 150, taken before the loss, is accepted because it is newer than the oldest buffered row. The scan applies S's rows above 150, passes 200, and S turns clean without message 200.
     - data corruption
     - A snapshot record whose N is below the last sequence number of the newest lost interval is discarded and counted as late.
     - planned: ``snapshot_before_loss`` (snapshots not built yet; the rule is in the specification and the protocol model)
   * - DR-19
     - Line A loses session X's last frame and then delivers session Y's first frame. The Y frame retires X, so line B's copy is dropped. No gap was open, so nothing is declared lost and every symbol stays clean without ten messages.
     - data corruption
     - Every session change is a lost interval, reported with a ``SESSION`` record, and every symbol turns stale until a snapshot restores it.
     - ``session_change_no_gap`` (passes)
   * - DR-20
     - With one gap lost and another open at 140, a snapshot restores S as of 200 and S turns poisoned. The retransmission of 140, an older bid for S, is applied in place on top of the snapshot, and the applied point falls back to 140.
     - data corruption
     - Every message, including fills and live messages, is checked against its symbol's applied point. A message at or below it only consumes its sequence number.
     - planned: ``fill_below_snapshot`` (snapshots not built yet; the applied-point check on every message is built)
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
