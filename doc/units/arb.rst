Arbiter (sfh_arb)
=================

The arbiter picks one ingress head frame at a time, decides which of its messages are kept, and moves the frame onto the 128-bit message path together with the in-band markers. It owns the sequence state: the session and the last four retired sessions, ``expected``, the four-entry gap table, the dropped range, and the last four lost intervals. It is split into seven modules along its stages.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sfh_arb``
     - Connects the stages, gap table controls, pops and pipeline flush, line reads
   * - ``sfh_arb_sel``
     - Two-stage select and classify pipeline over the three heads, and the frame decision (instantiates ``sfh_arb_keep``)
   * - ``sfh_arb_keep``
     - Keep intervals (trim and classify) and the frame decision
   * - ``sfh_arb_seq``
     - Sequence state, idle actions, window base, counter events, status
   * - ``sfh_arb_xfer``
     - Frame in flight, frame reader, marker issue, output queue
   * - ``sfh_arb_gaps``
     - Gap entries, B-wait timer, gap reports, lost intervals (instantiates ``sfh_arb_req``)
   * - ``sfh_arb_req``
     - Request scheduler: request register, timeouts, retries and the life limit of each entry

Pipeline
========

Cycle numbers count from the cycle in which a head descriptor is first seen.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - pre-stage
     - The frame end (first sequence number plus count) of every head is registered.
   * - 1
     - S1
     - For each line, 64-bit compares of the head against ``expected`` and the current and retired sessions. The line is marked as a cut-through continuation, or as actionable (its end status is known and it is not held behind a gap in B-wait).
   * - 2
     - S2
     - One line is picked: a continuation on A, then on B, then the recovery stream, then A, then B. The picked head is placed against every gap entry, the window limits and the lost intervals, each result reduced to a sign, a "beyond 16 bits" flag and 16 low bits. For every gap entry the stage also registers whether its first and its end offset reach the message count, and whether the entry overlaps the frame.
   * - 3
     - decide
     - Keep intervals are formed by 16-bit compares against the bounds of the part, and the frame is dispatched, popped, held, or opens a gap.
   * - 4 on
     - read
     - One FIFO word is read per cycle. Read data returns one cycle later and is written into a four-entry output queue, which drives ``frm_*``.

Every change of the sequence state, the gap table or a head (any pop) invalidates both pipeline stages, so a decision is only ever taken on results computed from the current state. A frame of N words therefore costs N + 4 cycles on the message path: the decision, the words, ``FRAME_END`` and two cycles to refill the pipeline. A cut-through word is read in the cycle in which ``hd_avail`` shows it, and appears on ``frm_*`` two cycles later.

Frame decisions
===============

A decision is taken in the idle state on the picked head only. The rules below are applied in order.

.. list-table::
   :header-rows: 1

   * - Head
     - Action
   * - end status known and bad
     - popped, no count (the ingress counted it)
   * - message count zero
     - popped when its end status is known, no count
   * - current session, snapshot
     - sent whole with one ``SNAP`` interval once good
   * - current session, first sequence number beyond ``expected``
     - once good: declares the oldest real entry lost when its frame end passes that entry's limit, is popped and counted in ``DROPPED`` when its frame end lies above the window limit while a scan or a walk holds the base below ``C`` (see `Window limit`_), otherwise opens a gap in B-wait ``[expected, first)`` and stays at its head, or with no free entry is popped and counted in ``DROPPED`` and ``NO_ENTRY``, and its frame end becomes the dropped range
   * - current session, cut-through continuation
     - dispatched at once with class ``PROV``, ``expected`` moves to the frame end
   * - current session, anything else
     - once good: popped if nothing is kept, otherwise dispatched with ``FILL`` intervals for every open real gap it covers and a ``LIVE`` or ``POST`` interval from ``expected`` on
   * - retired session
     - popped once good, ``RETIRED``, and ``LATE_FILLS`` on the recovery stream
   * - never-seen session on line A or B
     - once good: session start or change, and the frame is sent whole as ``LIVE``
   * - never-seen session on the recovery stream
     - popped once good, ``DROPPED``, and ``LATE_FILLS`` unless it is a snapshot

A popped frame with nothing kept is counted in ``DUPLICATE``, except on the recovery stream when it overlaps a kept lost interval (``DROPPED`` and ``LATE_FILLS``), and except when a part of a gap that it held could not be kept (``DROPPED`` and ``NO_ENTRY``). A part is not kept when it is the middle of a gap wider than 8,192 with no free entry, or when the gap holds delivered messages and the frame covers a delivered row, unless every row of the frame is delivered.

A continuation is a line A or B head of the current session whose range contains ``expected``, with no real gap open, a started session, and no forced verification for that line. It is forwarded cut-through whether or not its end status is already known, so the class depends on the frame and not on its timing. A frame whose head needed the window limit is marked for verification and is never sent cut-through.

Keep intervals
--------------

Intervals 0 to 3 hold the fills in sequence order, one per gap entry. The order of the gap entries is kept as a 4 x 4 "below" matrix that is written when an entry is allocated, so the rank of each entry is known without a compare. Interval 4 holds the part at and beyond ``expected``. Unused intervals are all zero.

Frame in flight
---------------

Words are read from ``hd_start`` and wrap at 512. A cut-through frame reads only words below ``hd_avail``. When its end status turns bad, the words already written are still read, so that every message the frame holds is applied and then corrected. Reading stops at the first word never written, and ``FRAME_END`` is sent with the good bit clear and ``expected`` rolled back to its first kept sequence number. A frame cut short, by a full line FIFO or by ending early, never writes all its words. It then has no word flagged ``frm_last``, and its ``FRAME_END`` closes it at the splitter. ``FRAME_END`` of a cut-through frame waits for ``hd_done``. The head is popped in the cycle ``FRAME_END`` is issued, and the gap entries that the frame filled are updated in the same cycle.

A new frame is dispatched only once the output queue holds no word of the previous one, because ``frm_line``, ``frm_first_seq``, ``frm_count`` and ``frm_keep`` are driven from one frame context.

Markers
=======

The issue slot takes, in this order: a pending gap report, a pending ``SESSION`` marker, ``FRAME_END``, and the next frame word. A marker can therefore go between two words of a frame. A gap report is one ``GAP_SET`` for the current state of its entry. An entry in B-wait is never reported. It is opened and freed without a report, and its first report is sent when it becomes real or is declared lost as it leaves B-wait. An entry reported lost is freed and recorded as the newest lost interval in the cycle its report is issued. The new upper entry of a split is reported after its parent.

Gap table
=========

Each entry holds its state, its first and end (one past the last) sequence numbers, the first plus 8,192 (registered one cycle later) and a report flag. Its request state lies in ``sfh_arb_req`` (see `Request scheduler`_).

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - gap opened
     - lowest free entry, state held, B-wait timer loaded with ``BWAIT``, counted in ``GAPS``
   * - ``expected`` reaches the end of the held entry, no cut-through frame in flight
     - entry freed without a report
   * - B-wait timer at zero, mover idle, end within the window limit or base at ``C``
     - state real, first set to ``expected``, ``expected`` moves to the end, report, request pending
   * - B-wait timer at zero, mover idle, end above the window limit, base held by a scan or a walk
     - state lost, first set to ``expected``, ``expected`` moves to the end, report, no request, counted in ``WINDOW``
   * - request accepted
     - timer loaded with ``REQ_TIMEOUT``, counted in ``REQUESTS`` or ``RETRIES``
   * - timer at zero, entry not filled by the frame in flight
     - attempt below ``RETRY_LIMIT``: request again with the next attempt number, otherwise state lost and report
   * - fill covering the front, the back or both
     - first or end moved, or freed, and reported after ``FRAME_END``
   * - fill of the middle, free entry, nothing delivered inside
     - parent keeps the lower part, the lowest free entry takes the upper part with the parent's request state
   * - fill of the middle, otherwise
     - rows of the fill marked delivered, entry marked as holding delivered rows, no report
   * - window limit
     - oldest real entry lost, counted in ``WINDOW``
   * - session change
     - every real entry lost, a held entry freed without a report

Only one B-wait timer exists, because a frame beyond ``expected`` is held while a gap is in B-wait, so no second gap can open. The held entry always starts at ``expected``.

Delivered map
-------------

The map holds one bit per replay row (sequence number modulo 8,192) in 256 words of 32 bits. A bit is set for every row of a fill taken into the middle of a gap, and means that the message was delivered although its gap entry still covers it. Each entry has a flag (``mixed_q``) that is set by such a fill and cleared when the entry is allocated, and a flag (``narrow_q``) that the entry spans at most 8,192 numbers, registered one cycle after its first or end changes.

The map lies in ``sfh_arb_map``. Every word has two summary bits, registered with it, that tell whether any bit of the word is set (``any_q``) and whether any bit is clear (``open_q``). The map changes by one range per cycle, registered at its cause and applied in the next cycle, so the frame decision does not reach the map's flops. No search reads the map in that cycle, because every change also invalidates the selection for two cycles. The range term of a word is built once from its compares with the first and last word of the range and two 32-bit edge masks that all words share. The row count (``SFH_MAP_ROWS``) and word width (``SFH_MAP_WORD_W``) are set in ``sfh_params.vh``, and the index widths follow from them. The formal proofs build a map of 16 rows, as described in Formal proofs of the arbiter, section Harness.

.. list-table::
   :header-rows: 1

   * - Event
     - Map change
   * - gap opened
     - rows from ``expected`` to the new end cleared, all rows for a gap of 8,192 or more
   * - fill of the middle taken without a split
     - rows of the fill set
   * - fill covering the front of an entry that holds delivered rows
     - first moved to the first clear row at or beyond the fill end, the rows passed cleared, entry freed if that row is at or beyond its end

A search finds the first row at or after a start row whose bit is set, or clear, and takes two cycles. The first stage looks in the start word above the start bit and, through the summary rotated to the start word, for the next word that holds a match, and registers both. The second stage reads that word and gives the distance to the match. Bits below the start bit in the start word are not searched, and a search that finds nothing gives 8,192. The first of a real entry is therefore never a delivered row, and the message at the first of an entry is always missing.

The map is correct only while every open gap lies within 8,192 numbers of the others, which the window limit keeps once a frame moves ``expected``. A gap opened by a frame far beyond the oldest real gap breaks this until the next frame beyond ``expected`` is decided.

Fills in parts
--------------

A frame whose kept range reaches an entry that holds delivered rows is decided in parts, each free of delivered messages, so that every part is a clean fill. Every line has a cursor, the index of the first message of its head frame not yet dealt with, which is 0 for a fresh frame, and a flag that a part of that frame has been dispatched (``sfh_arb_run``).

The part is found for the lowest such entry whose kept range in the frame ends above the cursor, with three searches of two cycles each:

#. The first clear row from the cursor, or from the entry's first kept message if that is higher, gives the start of the part. A cursor below the entry's range is the start itself.
#. The first set row from there, below the end of the entry's kept range, gives the end of the part. With none, the part ends at the end of that range if another such entry lies higher in the frame, and otherwise at the end of the frame.
#. The first clear row from the end of the part gives the cursor for the next part and the distance by which the first of an entry filled at its front moves.

The part is then decided as a frame of its own. Keep intervals, front and back flags, splits and the part at and beyond ``expected`` all use the part's bounds, and the gap table is given the part's first and end sequence numbers. In an entry that holds delivered rows a fill of the middle is never split, and it is taken unless the entry spans more than 8,192 numbers. The frame words are read whole from the descriptor's start, and the keep intervals select the part's messages.

When more of the frame follows the part, the frame is not popped at its ``FRAME_END``. It is decided again from the cursor against the gap table that the part left behind, and the search runs again. A part that keeps nothing moves the cursor on without a dispatch. The frame is popped at the ``FRAME_END`` of its last part, or when a later decision keeps nothing of it. A frame is counted in ``DUPLICATE`` only if no part of it was dispatched. Each message is kept by one part only, so it is counted once in ``MESSAGES``.

The search adds seven cycles before every decision of such a frame. A frame that reaches no entry holding delivered rows takes no search, and is decided in the same cycle as before.

Request scheduler
=================

``sfh_arb_req`` holds the request state of every entry and the request register that drives ``m_gap_*``. The gap table tells it when an entry is allocated, becomes real, is freed or given up, has its lost report issued, is frozen by a fill in flight, or is split, and it returns a give-up flag per entry.

.. list-table::
   :header-rows: 1

   * - Register (per entry)
     - Width
     - Meaning
   * - ``pend_q``
     - 1
     - a request is due and not yet loaded
   * - ``offered_q``
     - 1
     - the request register holds this entry's request
   * - ``run_q``, ``timer_q``
     - 1, 24
     - the timeout of the latest accepted request is running
   * - ``tries_q``
     - 4
     - attempt number of the next request
   * - ``started_q``
     - 1
     - the gap's first request has been accepted
   * - ``life_q``, ``laps_q``
     - 25, 4
     - life limit, running while the entry is real

The register is loaded when it is empty. Entries with a request due are served in round-robin order from the entry after the one loaded last (``turn_q``), so a due request waits behind at most one request of every other entry. Loading only into an empty register leaves one idle cycle after each acceptance, so with ``m_gap_tready`` high every request takes two cycles. The bound in the specification, 5 x (K + 2) cycles from falling due to acceptance, is three requests of other entries, one left over from an earlier gap on the same entry, and the entry's own request, each taking K + 2 cycles.

A timeout is loaded with ``REQ_TIMEOUT`` when the request is accepted and counts down. At zero the entry is given up if ``tries_q`` has reached ``RETRY_LIMIT`` and otherwise gets a retry. The life counter is loaded with ``REQ_TIMEOUT`` + 16 when B-wait ends and again at the first acceptance, and is reloaded with ``REQ_TIMEOUT`` ``RETRY_LIMIT`` times (``laps_q``), so it runs out ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 16 cycles after the first acceptance whatever the retries did, and the entry is then given up. The load at the end of B-wait gives up a gap whose first request is never accepted, which otherwise would stay open until the window limit ends it, with hedging suppressed all that time. This avoids a multiplier and keeps the limit independent of how long the requests waited. With the register served at full rate, retries take three cycles beyond the timeout each, so the life limit only cuts the last attempt short from ``RETRY_LIMIT`` 6 on, or when requests waited. A frozen entry neither times out nor runs out of life until the fill frame has ended.

On a split the upper part takes the next-cycle request state of its parent, including a request being loaded or accepted in the same cycle. An entry freed while its request is still in the register can be allocated again, and the request left in the register then carries the old entry's range and number.

Window limit
============

For a good frame that would move ``expected`` to its frame end ``E``, the limit is checked in two steps. If any real entry has first + 8,192 below ``E``, the oldest real entry is declared lost and the frame is decided again. Otherwise, if ``E`` is above the window limit, the frame is popped and counted in ``DROPPED``, unless the limit can still rise for what went ahead of it, in which case the frame waits at its head. The first step uses the gap table itself, so several gaps are not declared lost while the commit point is still catching up. Every limit saturates at 2^64 - 1, so a limit past 2^64 can never be passed.

A frame whose first sequence number lies beyond ``expected`` takes both steps before it opens its gap, because the gap moves ``expected`` to that number when it leaves B-wait, and its fills are written below it. The first step declares the real entries it passes lost, so the new gap lies within 8,192 of every open gap. When ``E`` is then above the window limit, the frame waits at its head while the limit can still rise (see below). It is popped and counted in ``DROPPED`` without opening a gap while a scan or a walk holds the base (``walk_hold_q``, see below), and the range up to it is opened later by a frame that fits. Otherwise a walk would count its head back from an ``expected`` more than 8,192 above it, and a fill would overwrite a row that a walk has still to read. With the base at ``C`` the frame opens its gap.

A restore decided during B-wait can start a scan that leaves walks behind, so the end of B-wait checks the held entry against the limit once more. ``held_over_q`` registers whether the end that the held entry has in the next cycle lies above the window limit. It is loaded from the frame's first sequence number when a frame opens the gap, from the dropped range when that is opened, and from ``held_end_q`` otherwise, three compares made side by side so that the decision only selects. A held entry keeps the end it was opened with, so ``held_end_q`` is a copy of it taken at the open, which keeps the gap table's entry multiplexer off the compare. When B-wait is over and ``held_over_q`` is set, the end of B-wait waits under the same conditions as a frame over the limit (see below). No frame is decided meanwhile, so the wait ends once the items already sent have shown on the base. The entry is then declared lost while ``walk_hold_q`` is set: ``expected`` moves to its end, its report carries the lost state, no request is made, and the event is counted in ``WINDOW``. Otherwise it becomes real, and when its end lies above the limit the first step declares the oldest real entries lost at the frame's next decisions until the frame fits, so the frame is then delivered. An entry whose end lies within the limit becomes real as soon as its timer has run out.

A frame that keeps only fills takes the second step too, because ``expected`` can lie above the window limit while a gap is in B-wait or after it has left it. It waits while the limit can still rise, and is otherwise popped and counted in ``DROPPED``.

The window base from ``sfh_spc`` is min(``spc_commit``, ``spc_walk_low``). It is registered once, and the limit (base + 8,192) once more, so the limit shows the speculation controller as it was two cycles earlier. The base in ``sfh_spc`` moves only when it takes an item, which is several cycles after the arbiter has sent it, so the arbiter keeps its own account of what is on the way.

.. list-table::
   :header-rows: 1

   * - Register
     - Width
     - Meaning
   * - ``fly_q``
     - 8
     - frames dispatched whose ``FRAME_END`` ``sfh_spc`` has not yet taken
   * - ``lost_fly_q``
     - 4
     - lost reports issued that ``sfh_spc`` has not yet shown on its base
   * - ``sess_wait_q``
     - 8
     - frames still to be taken up to the first frame of the current session, zero when no session hold is on
   * - ``sess_lim_q``
     - 64
     - first sequence number of that frame + 8,192
   * - ``snap_wait_q``
     - 8
     - frames still to be taken up to the last snapshot frame held, zero when no snapshot hold is on
   * - ``snap_lim_q``
     - 64
     - lowest ``N`` + 8,193 of the snapshot frames held
   * - ``fly_wait_q``
     - 1
     - a frame was dispatched in the last cycle or ``fly_q`` is not zero
   * - ``catch_up_q``
     - 1
     - no entry is real and ``spc_commit`` differs from ``expected``
   * - ``walk_hold_q``
     - 1
     - ``spc_walks_pending``, or ``spc_walk_low`` below ``spc_commit``
   * - ``held_end_q``
     - 64
     - end of the held entry, loaded when a gap is opened
   * - ``held_over_q``
     - 1
     - the end of the held entry lies above the limit in force, one cycle old

``spc_taken`` carries two pulses from ``sfh_spc``. The end pulse comes two cycles after ``sfh_spc`` takes a ``FRAME_END``, when its commit point and scan pointer show that frame, but not yet the scan that the gap report after a fill of the last gap starts. The lost pulse comes once a lost report has been taken and its effect on the base has settled (see the speculation controller chapter, section "Markers"). Both are registered once more here, so that a count falls in the cycle in which the registered limit shows the item. Frames end in the order they are dispatched, so a hold that counts the frames in flight at its dispatch ends exactly when its own frame has been taken.

The limit in force is the lowest of these:

* ``sess_lim_q`` while a session hold is on, and the limit from ``sfh_spc`` otherwise,
* ``snap_lim_q`` while a snapshot hold is on.

A frame over the limit waits while a session or snapshot hold is on, while ``lost_fly_q`` is not zero, while a gap entry is lost and its report has not been issued, while ``fly_wait_q`` is set, or while ``catch_up_q`` is set and ``walk_hold_q`` is not. With no real entry ``spc_commit`` equals ``expected`` exactly when ``sfh_spc`` has applied every frame and gap report sent ahead. The fill of the last gap needs the last wait, because its gap report and the scan that report starts follow its ``FRAME_END``, and the walks of its symbols show on the base only when that scan ends, which ``fly_q`` does not see. ``catch_up_q`` and ``walk_hold_q`` are registered from the same cycle of ``sfh_spc``, so in the cycle in which ``spc_commit`` reaches ``expected`` at the scan end the hold of the new walks is already set. ``spc_walks_pending`` is the scan that has to end in the ``SFH_NO_SPEC`` build, where the scan pointer equals ``C``, so there a frame over the limit is dropped during that scan rather than kept waiting for most of the window. The waits are bounded by the message path, because every item they wait for has already been issued. A lost report shows on the base once the scan it started has ended, or at once while that scan has rows to read. After the last gap has been declared lost every symbol is stale and the scan has nothing to read, so in every build it ends once the frame on the message path has ended, and the base moves to ``expected``. The frame that triggered the window limit is then decided against that base.

Session hold
------------

The first frame of a session is dispatched whatever the window, and ``sfh_spc`` takes on the new session only when that frame, or the ``SESSION`` marker ahead of it, reaches it. Until then its base is 0, or the last session's. From the dispatch of the session's first frame the limit is therefore its first sequence number + 8,192 until ``sfh_spc`` has taken the frame, which lets the frames behind it be forwarded at once. A session hold ends any snapshot hold of the old session, because the session change makes every symbol stale.

Snapshot hold
-------------

A restore moves the scan pointer back to ``N + 1`` when its record is decided in ``sfh_spc``, several cycles after the snapshot frame has left the arbiter. The frames behind it are decided in that time, so from the dispatch of a snapshot frame of the current session the limit is at most ``N + 8193`` until ``sfh_spc`` has taken that frame. A later snapshot frame extends the hold to its own frame and keeps the lowest limit. Once the frame has been taken, ``sfh_spc`` shows its own base, which is at most ``N + 1`` after a restore and is not lowered by a record that was ignored or late. A frame that does not fit below the held limit waits for the end of the hold rather than being dropped, so an ignored snapshot drops nothing.

The hold is taken for every snapshot frame of the current session, also when ``N + 8193`` lies below ``expected``. Rule 3 of the snapshot decision is judged in ``sfh_spc`` against ``H``, one past the highest sequence number passed on. While a gap has left B-wait and the frame behind it has not been passed on, ``H`` lies below ``expected`` by the width of the gap, so the arbiter cannot tell from ``expected`` which records will be late. With the limit below ``expected`` every frame that ends past it waits until the hold ends, and is then decided against the base of ``sfh_spc`` like any frame over the limit. Only a snapshot frame whose ``N`` is 2^64 - 1 takes no hold, because its limit saturates and would hold back no frame. The selection stage flags that ``N`` with the pick (``sel_first_max``).

Dropped range and sessions
==========================

The dropped range is the highest frame end of the frames dropped for want of an entry. It keeps ``gap_active`` high until ``expected`` reaches it, and it is opened as a held gap at ``expected`` as soon as an entry is free and no gap is in B-wait.

On a session change the old session is pushed onto the retired list, the gap entries are declared lost, the dropped range is cleared, and ``SESSION`` follows the lost reports. Its ``expected`` field is the first sequence number of the new session. The interval from 0 to one below that number is recorded as a lost interval when the ``SESSION`` marker is issued, and counted in ``LOST``. The first session after reset sends no marker.

Status and counters
===================

``gap_active`` is registered and is high while an entry is held or real or a dropped range is outstanding. ``arb_open_gaps`` counts held and real entries. Every counter event is registered, so it is seen one cycle after its cause.

Reset
=====

Every control flop, the sequence state, the gap table, the request state and the lost intervals are reset by ``rst_n``. Frame context and pipeline data flops have no reset and are qualified by the idle state and the pipeline valid bits, which are reset. Decisions wait for ``sweep_done``. ``cfg_enable`` is not used, because frames are enabled at the ingress. A gap in B-wait becomes real on time whether or not walks are pending, unless its end lies above the window limit (see `Window limit`_).

Timing
======

S1 holds one 64-bit compare or subtract per result, followed by a few gates. S2 holds the line pick, a three-way multiplexer and one 64-bit subtract or compare per result. The compares of the low 16 bits of each gap offset with the message count run beside the carry of the subtract, so the clamp of an offset to the frame is a two-level multiplexer in the decision cycle. Each 64-bit compare is a single carry chain.

The decision cycle holds 16-bit compares of the registered offsets with the bounds of the part, and the interval multiplexers. Whether the frame reaches an entry holding delivered rows (``mix_any``) is known only after the compares with the cursor, so the keep bits, the front and back flags, the part at and beyond ``expected`` and the decision are formed for both possible parts at once: from the cursor to the message count, and the part found by the search (``run_lo`` to ``run_hi``). ``mix_any`` then selects one set. No decision reads the delivered map. The window check at the end of B-wait reads only the registered compare ``held_over_q`` and the registered waits. A frame decided in parts uses the registered results of the searches, each of which is split into two stages by a register after the summary search, and the ``FRAME_END`` cycle adds a registered distance to the first of an entry. The gap table applies a fill on the ``FRAME_END`` slot without waiting for ``hd_done``, which only a cut-through frame waits for, and a cut-through frame fills no gap.

Synthesized out of context and then buffered and sized at the slow corner (``make build/syn/units/default/arb/summary.txt``), the unit meets 2,560 ps with a worst setup slack of +341.1 ps and no failing endpoint (183,189 cells, 21,882 um2, no wire delay). The worst path runs from the gap states through the held entry's end and the compare that closes a held gap to ``decide`` and the search state of the delivered map (``u_run/state_q``, 56 cells), and the pick stage's valid flag has +382.4 ps. Layout has not been run on this RTL.

Checks
======

The bound checker ``sfh_arb_chk`` asserts the ``frm_*`` and ``m_gap_*`` handshakes, the ingress port rules (pop and read only with a valid head, one read at a time), that the output queue never overflows, word byte counts and marker kinds, and that no entry in B-wait has a report pending and no ``GAP_SET`` marker carries the held state. It checks that a frame starts with ``frm_first`` only after the previous frame's ``FRAME_END``, that every frame is closed by a ``frm_last`` word before its ``FRAME_END`` unless that marker is a bad cut-through verdict, and that a cut-through frame ends only after every word written has been read. It also asserts that at most one cut-through frame is in flight, that keep intervals are disjoint and ascending, that ``expected`` moves back only on a bad verdict or a session change, that every real entry lies below ``expected``, that the session changes only at a verified frame, and that a cut-through frame changes no gap entry except to report it lost. Each ordering property is also written as a clocked ``assert property`` of one expression. It asserts that a frame is dropped for the window only while no session or snapshot hold is on, no gap entry is lost and no lost report is on its way to ``sfh_spc``, counted from the issue of the report to its pulse on ``spc_taken``. ``a_held_lost`` asserts that a held entry is declared lost as it leaves B-wait only when its end lay above the limit and a scan or a walk held the base two cycles earlier, with no hold on and no frame or lost report on its way, and that the lost interval runs from the ``expected`` of that cycle to the end to which ``expected`` moves. ``a_held_real_over`` asserts that a held entry whose end lies above the limit becomes real only with the base at ``C`` and nothing on its way. Another assertion ties ``held_end_q`` to the gap table's held end while an entry is held. The stability of a head descriptor is an assumption on the ingress.

For fills in parts it asserts that a frame held for another part is not popped at its ``FRAME_END`` and stays at the head of its line, that the next part of that frame starts at or above the cursor left by the last one, and that a part with nothing kept moves the cursor forward. It also asserts that no fill interval of a part covers a delivered row, that the first of a real entry holding delivered rows is never a delivered row, and that the summary bits of every map word match the word.

Two checks cover the request scheduler. ``a_progress_life`` asserts that a real entry is closed or given up within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 17 cycles of the end of its B-wait, or of its gap's first accepted request once there is one, extended by the cycles a fill frame of the entry has been in flight, with the age of a split parent carried over to its upper part. ``REQ_TIMEOUT`` is the highest value the register held since the age last started, because a write does not change a timeout or life already loaded. ``a_request_fair`` asserts that while an entry has a request due, at most three requests of other entries are loaded before its own.

Three checks follow the sequence numbers of the current session at full width. The checker keeps the intervals forwarded in kept intervals (other than snapshot intervals) and the intervals reported lost, each as a merged list that a session frame restarts at its first sequence number. ``a_dup_none`` asserts that no kept interval overlaps one already forwarded, and ``a_dup_inside`` that none lies below the session's first sequence number. A bad verdict takes the intervals of its cut-through frame back out of the list. ``a_lost_none`` asserts that every sequence number from the session's first frame up to ``expected`` was forwarded, lies in a gap entry that is not free, or lies in an interval reported lost. Gap entries left over from the previous session are not counted as open, and their lost reports are not counted. These are the concurrent forms of ``f_dup_none``, ``f_dup_inside`` and ``f_lost_none`` (see the formal proofs of the arbiter), and they run in every top-level test.
