===========================
Scheelite-FH interface
===========================

Scheelite-FH receives one market-data feed on two duplicated Ethernet lines (A and B) and a recovery stream, and delivers one gap-free, in-order message stream to a per-symbol fair-value filter for 4,096 symbols. Each applied message produces a 128-bit record for the quote engine. A hedge signal is produced when a committed fair value leaves its hysteresis band. Gaps in the sequence are requested from the host on the gap-request stream and filled from the recovery stream, and messages beyond a gap are applied speculatively until the gap closes.

This document specifies what is seen at the ports and registers. It is the reference for the transaction-level model and the testbench. Internal unit interfaces are described in the microarchitecture document.

Clock and reset
===============

The block has one clock, ``clk``, at 390.625 MHz, and one active-low asynchronous reset, ``rst_n``. The reset is released through a two-stage synchronizer, so the block leaves reset two rising edges after ``rst_n`` rises. There is one clock domain, so a reset always resets the whole block. No port accepts a transfer while the block is in reset or while the reset sweep runs (see `Reset and sweep`_).

The APB port holds ``pready`` low while the block is in reset and in the first cycle after it leaves reset, and nothing is read or written in that time. From the second cycle on, ``pready`` follows the rules under `Registers`_. A transfer whose access phase starts in reset or in the first cycle waits and completes in the second cycle, with the read data, the error response and the write effect of that cycle. A transfer whose setup phase is in the first cycle completes in the second cycle without a wait state. Counting the rising edges of ``clk`` at which ``rst_n`` is high from 1, the block leaves reset at edge 2, ``pready`` is first high after edge 3, and the earliest transfer completes at edge 4.

Ports
=====

Every stream follows AXI4-Stream rules. Byte ``i`` of a beat is ``tdata[8*i+7:8*i]``, and byte 0 is the first on the wire.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 390.625 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``s_a_tdata``
     - in
     - 64
     - Line A frame data.
   * - ``s_a_tkeep``
     - in
     - 8
     - Line A byte enables. All ones except on the last beat, where they are contiguous from bit 0.
   * - ``s_a_tvalid``
     - in
     - 1
     - Line A beat valid. There is no ``tready``, so every beat is taken.
   * - ``s_a_tlast``
     - in
     - 1
     - Line A last beat of a frame.
   * - ``s_a_tuser``
     - in
     - 1
     - Line A bad FCS, valid on the last beat.
   * - ``s_b_*``
     - in
     -
     - Line B, the same five signals as line A. Absent in the ``SFH_NO_LINEB`` build.
   * - ``s_r_tdata``
     - in
     - 64
     - Recovery stream data (retransmissions and snapshots from the host).
   * - ``s_r_tkeep``
     - in
     - 8
     - Recovery stream byte enables, as for line A.
   * - ``s_r_tvalid``
     - in
     - 1
     - Recovery stream beat valid.
   * - ``s_r_tready``
     - out
     - 1
     - Recovery stream ready.
   * - ``s_r_tlast``
     - in
     - 1
     - Recovery stream last beat.
   * - ``s_r_tuser``
     - in
     - 2
     - Bit 0 is a bad FCS, valid on the last beat. Bit 1 marks a snapshot frame, valid on the first beat.
   * - ``m_gap_tdata``
     - out
     - 160
     - Gap request (see `Gap requests`_).
   * - ``m_gap_tvalid``
     - out
     - 1
     - Gap request valid.
   * - ``m_gap_tready``
     - in
     - 1
     - Gap request ready.
   * - ``m_rec_tdata``
     - out
     - 128
     - Record (see `Records`_).
   * - ``m_rec_tvalid``
     - out
     - 1
     - Record valid.
   * - ``m_rec_tready``
     - in
     - 1
     - Record ready.
   * - ``m_hdg_tdata``
     - out
     - 64
     - Hedge signal (see `Hedge gate`_).
   * - ``m_hdg_tvalid``
     - out
     - 1
     - Hedge valid for exactly one cycle. The stream has no ``tready`` and the quote engine must take every hedge.
   * - ``irq``
     - out
     - 1
     - Interrupt, high while a bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``paddr``
     - in
     - 16
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes. Every register is written whole, and a write with ``pstrb`` other than all ones is completed with ``pslverr``.
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pready``
     - out
     - 1
     - APB4 ready.
   * - ``pslverr``
     - out
     - 1
     - APB4 error.

Frames
======

Framing
-------

Lines A and B and the recovery stream carry Ethernet frames without preamble and without the FCS bytes. A frame is accepted when it has, in order:

* destination and source MAC addresses (12 bytes, not checked),
* an optional 802.1Q tag (ethertype 0x8100 and two bytes of tag control), then ethertype 0x0800,
* an IPv4 header of exactly 20 bytes (version 4, IHL 5), with no fragmentation (MF clear, offset zero), protocol 17, and a correct header checksum,
* a UDP header whose length equals the IPv4 total length minus 20,
* a UDP payload of at most 1,472 bytes that starts with the sequenced header.

The UDP checksum is not checked. Bytes after the IPv4 total length (Ethernet padding) are ignored. A frame longer than 1,522 bytes is cut at 1,522 bytes and counted as truncated.

On lines A and B, the destination IPv4 address and UDP destination port must match a valid entry of the group filter (``GROUP_IP`` and ``GROUP_PORT``). The recovery stream is not filtered.

Sequenced header
----------------

The UDP payload starts with a sequenced header of ``HDR_LEN`` bytes (at most 32). The session is the 8 bytes at ``SESSION_OFF``, the sequence number of the first message is the 8 bytes at ``SEQ_OFF``, and the message count is the 2 bytes at ``COUNT_OFF``. All three are big-endian and must lie inside the header. The reset values describe MoldUDP64, whose 10-byte session is represented by its last 8 bytes.

A header with a message count of zero is a heartbeat. It carries no message, does not move ``expected`` and is counted only in ``FRAMES`` (not in ``DUPLICATE``).

Messages
--------

The message area follows the sequenced header and runs to the end of the UDP payload. It holds a sequence of messages, each a 2-byte big-endian length ``L`` followed by ``L`` bytes of body. Message ``i`` (from 0) of a frame has sequence number ``first + i``. The message area must hold exactly ``count`` messages and end exactly at the end of the payload. A message whose index is at or beyond the header count is never kept.

Snapshot frames
---------------

A recovery-stream frame whose first beat has ``s_r_tuser[1]`` set is a snapshot frame. Its header sequence number ``N`` is the point its records are valid as of, and its messages are snapshot records that consume no sequence numbers. Retransmission frames may arrive between the frames of one snapshot.

Drop rules
----------

Every frame is counted in its line's ``FRAMES`` counter. A frame that fails a check is counted once, in the first matching counter of the table below, and none of its messages has any effect.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Failure
     - Counter
     - Known
   * - ethertype, IPv4 version, IHL, fragment or protocol
     - ``IP_HDR``
     - in the header, frame never leaves the ingress
   * - IPv4 header checksum
     - ``IP_CSUM``
     - in the header, frame never leaves the ingress
   * - UDP length not IPv4 total length minus 20, payload over 1,472 bytes or shorter than ``HDR_LEN``
     - ``UDP_LEN``
     - in the header, frame never leaves the ingress
   * - group filter miss (lines A and B)
     - ``GROUP_MISS``
     - in the header, frame never leaves the ingress
   * - bad FCS (``tuser`` on the last beat)
     - ``BAD_FCS``
     - at the end of the frame
   * - frame FIFO full (lines A and B)
     - ``FIFO_OVF``
     - at the end of the frame
   * - frame ends before the IPv4 total length, or is over 1,522 bytes
     - ``TRUNC``
     - at the end of the frame
   * - a message length runs past the end of the payload, or fewer than 2 bytes remain for a length
     - ``OVERRUN``
     - at the end of the frame
   * - message count differs from the header count
     - ``COUNT``
     - at the end of the frame

A header check fails only on bytes that were received. A frame that ends before its sequenced header is complete, and fails no earlier check, is counted in ``TRUNC`` (or ``BAD_FCS``, which takes precedence). A message area that ends cleanly after fewer messages than the header count is a ``COUNT`` failure, not an ``OVERRUN``.

A frame failing a check found at the end of the frame is a bad frame. If it was being forwarded cut-through, its effects are rolled back as described in `Provisional frames`_. Otherwise it is discarded before any message is used.

Within a good frame, a message whose type is unknown or whose locator is not in the locator table is a no-op. It consumes its sequence number, produces no record and is counted in ``UNKNOWN_TYPE`` or ``UNKNOWN_LOC`` of the frame's line.

The messages of a bad cut-through frame are not counted in ``MESSAGES``, ``UNKNOWN_TYPE`` or ``UNKNOWN_LOC``. The counts of a cut-through frame are added after its good verdict, one per cycle in which the frame's line has no other message to count, so they can reach the counters some cycles after its ``VERDICT`` record.

Line FIFOs
----------

Every accepted frame is stored in its line's frame FIFO, which holds frames (one descriptor each) and words of 16 bytes of message area. A frame takes ``ceil((UDP length - 8 - HDR_LEN) / 16)`` words. Its words and its descriptor are taken when its sequenced header has been parsed and given back when the frame is forwarded or dropped.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - FIFO
     - Frames
     - Words
     - When full
   * - line A, line B
     - 256
     - 1,024
     - frame dropped
   * - recovery stream
     - 16
     - 512
     - ``s_r_tready`` low

Lines A and B have no backpressure. On these lines, a frame whose words or descriptor do not fit when its sequenced header has been parsed is discarded whole. None of its bytes is written, and it is counted in ``FIFO_OVF`` at its end unless its FCS is bad. The recovery stream deasserts ``s_r_tready`` instead and loses nothing.

The line FIFOs are sized for the B-wait hold. A line that delivers frames back to back, one beat in every cycle, loses no frame to ``FIFO_OVF`` while one gap waits in B-wait for any ``BWAIT`` up to 1,024 cycles, provided the record stream is not stalled and no frame of the line was waiting in its FIFO when the gap was detected. This holds for frames of any length, from the shortest frame that reaches the FIFO (7 beats, a sequenced header of 8 bytes and one empty message) to the longest (191 beats, 92 words). The sizing covers the hold itself plus two maximum frames (382 cycles), which is the time to receive and check the frame that opens the gap and to finish a frame of another line that is being forwarded when B-wait ends. After the hold, the held frames are forwarded faster than the line delivers new ones, so the FIFO drains while the line carries at most one message per cycle. A backlog of shortest frames left by a hold of 1,024 cycles takes up to 8,600 cycles to drain at full line rate, and a second hold that starts before then can overflow.

Sequencing
==========

Session and expected
--------------------

The block tracks the current session, ``expected`` (one past the highest delivered sequence number), and up to four gaps. Only a good frame can create a gap, change the session or trigger the window limit. The first good frame on line A or B after reset starts the session, and ``expected`` is set to its first sequence number. That frame is delivered whole. From then on the window base (see `Window limit and gap entries`_) is at or above the session's first sequence number, however high the session starts, so the frames that follow are not held back by the window limit.

Keep rule and trimming
----------------------

A message of a frame of the current session is kept if its sequence number lies in an open gap or at or beyond ``expected``. Every other message is a duplicate and is trimmed. A frame whose messages are all duplicates is dropped whole and counted in ``DUPLICATE``. A frame that is half duplicate and half fill delivers only the fill.

A kept message at or beyond ``expected`` moves ``expected`` past it. When the first kept message of a frame lies beyond ``expected`` and no gap entry covers the range, the range from ``expected`` up to that message is a new gap.

Cut-through and verified frames
-------------------------------

A frame from line A or B whose first kept message is ``expected``, with no real gap open and a session already started, is forwarded cut-through: its messages are applied before the frame's end is checked. Its records are provisional until its verdict. Every other frame is forwarded only after its end checks have passed. Only one cut-through frame is in flight at a time.

Provisional frames
------------------

A cut-through frame ends with a ``VERDICT`` record. A good verdict commits every provisional record of the frame. A bad verdict discards them: ``expected`` returns to the frame's first sequence number, the committed state of every symbol is unchanged, and one ``CORRECTION`` record carrying the committed fair value goes out for every symbol with a ``PROVISIONAL`` record in the frame, in the order of their first message in the frame. The frame's sequence numbers are then delivered again from the other line or the recovery stream, and produce records again. A message cut short by the end of a truncated frame can still produce a ``PROVISIONAL`` record. Its value is undefined, and the bad ``VERDICT`` discards it.

Gaps
----

A new gap first waits in B-wait for ``BWAIT`` cycles, so that the other line can deliver the missing range in order. Frames beyond the gap are held in their FIFOs during B-wait. Hedging is suppressed from the cycle the gap is detected. If the missing range arrives in order within B-wait, the gap closes without a request.

B-wait is counted from the cycle the gap is detected, which no port shows. At the earliest, the first request of the gap falls due ``BWAIT`` + 6 cycles after the last beat of the frame that reveals the gap. This is the case when that frame is at the head of its line FIFO and no other frame is being passed on. The gap is detected only after a frame that is being passed on when the end status of the revealing frame is known, and B-wait ends only after a frame that is being passed on when its count runs out, so the request can fall due up to one frame later at each of these points.

When B-wait expires the gap becomes real, whether or not walks are pending, unless the window limit declares it lost at that point (see `Window limit and gap entries`_). A walk that reaches a row beyond the start of the oldest real gap flips its symbol there, so every row below the gap is committed and a ``SYM_COMMIT`` record goes out, and the rest of its chain waits for that gap. A fill for a symbol that is still walking waits until the walk has flipped. A gap request (session, first missing sequence number, count) is offered on the gap-request stream, the held frames are forwarded as post-gap frames, and their messages are applied speculatively. If no fill has closed the gap ``REQ_TIMEOUT`` cycles after a request was accepted, the request is sent again with the attempt number increased, up to ``RETRY_LIMIT`` retries. Every request carries the gap's current first missing sequence number and the count from there to the gap's end, so a retry after a partial answer does not ask again for what was delivered at either end. It can ask again for messages that were delivered inside that range. The timeout counts from acceptance and takes the ``REQ_TIMEOUT`` value at that cycle, so a write changes only requests accepted after it. How requests of several gaps share the stream, and how long they can wait, is given in `Gap requests`_.

A gap is filled by messages in its range from any line or the recovery stream. Messages may arrive in any order and any grouping. A fill of part of a gap shrinks it, or splits it when there is a free gap entry. With no free entry, or in a gap that already holds such a fill, a fill of the middle is delivered and remembered inside the gap, and the gap's first missing sequence number later moves past it. A gap closes when every message in its range has been delivered.

A message is never delivered twice. A frame that repeats messages delivered inside a gap still delivers every other message it holds of that gap, so a gap takes fills of any grouping. Such a frame is counted in ``DUPLICATE`` only if none of its messages is delivered. A gap that spans more than 8,192 sequence numbers takes no fill of its middle without a free entry. Such a fill is dropped and counted in ``DROPPED`` and ``NO_ENTRY``, and its messages are asked for again by the next retry.

When a fill splits a gap, the lower part keeps the gap entry and the upper part takes a free one. Both parts keep the gap's age (counted as for the bound on every gap below), its attempt number and the timeout that is running, and from then on each part is requested, retried, closed and declared lost on its own. The requests of the upper part carry its own entry number and continue the attempt numbers of the gap, so its first request after the split is a retry unless the gap's first request had not been accepted yet. A request of the gap that is waiting on ``m_gap_tready`` at the split still covers both parts, and both timeouts start when it is accepted.

A gap that is still open when its last retry times out is declared lost. A gap is also declared lost once ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 16 cycles have passed since its first request was accepted, or, while that request has not been accepted, since the gap's B-wait ended. This holds even if its last retry has not timed out or has not been sent yet. The limit only acts when requests of the gap had to wait on the gap-request stream or behind requests of other gaps, and it then shortens the last attempt or ends the gap before its first request is accepted. A lost gap is treated as filled with nothing, so the commit point passes it. A ``LOST`` record reports the interval from the gap's first missing sequence number to its end, which can hold messages delivered inside the gap, and every symbol becomes stale. The last four lost intervals are kept in ``LOST_*`` registers. A later message inside one of them is discarded and counted as a late fill.

Every gap, and every part of a split gap, closes or is declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of the acceptance of the gap's first request, whatever the other gaps and ``m_gap_tready`` do. Until that request is accepted, the time counts from the end of the gap's B-wait, when the request falls due, so a gap whose first request is never accepted closes or is declared lost within the same time of the end of its B-wait. The time is counted to the ``LOST`` record of the part, or to the record of the last message that closes it, and cycles in which ``m_rec_tready`` is low are not counted. The timeout of a gap is not checked while a frame that fills part of it is being forwarded (see `Where two requests meet`_), so a fill frame in flight when the time runs out is completed first and the bound is extended by the cycles that frame takes on the message path.

Window limit and gap entries
----------------------------

The replay buffer holds 8,192 rows, one per sequence number modulo 8,192. When a good frame would move ``expected`` past ``C + 8192``, where ``C`` is the commit point, the oldest open gap is declared lost until the frame fits.

For a frame beyond ``expected`` this happens before the frame opens its own gap, so a gap is never opened more than 8,192 above the first number of an open gap.

Rows that the scan or a walk has still to read are protected as well. The window base is the lowest of ``C``, the scan pointer and the lowest row that a lagging symbol has still to replay. A good frame that would still move ``expected`` past the window base plus 8,192 once the gaps above have been declared lost is dropped while the scan or a walk holds the base below ``C``, counted in ``DROPPED``, and its range is recovered later as a gap. Otherwise the base is ``C`` itself, and a frame beyond ``expected`` opens its own gap even when that gap alone takes ``expected`` past the window, as after a loss of more than 8,192 messages with no gap open. A gap is checked against the window again when its B-wait ends. If its end then lies past the window base plus 8,192 while the scan or a walk holds the base below ``C``, the gap is declared lost when it leaves B-wait instead of becoming real. No request is sent for it, and a ``LOST`` record reports it from ``expected`` at that time to its end minus one once the walks and the scan have applied the messages below it. Every symbol then becomes stale, and the frames held behind the gap are delivered once they fit. Otherwise the gap becomes real, and when it has taken ``expected`` past ``C + 8192`` the rule above declares the oldest open gap lost at the next decision of the frame behind it, which is delivered once it fits. A fill is held to the same limit. A frame of fills that ends past the window base plus 8,192 waits while the limit can still rise and is otherwise dropped and counted in ``DROPPED``, and its messages are asked for again by the next retry. The rows that the scan or a walk has still to read are therefore never overwritten. Under sustained overload, such as a record stream that stays throttled while line A runs at full rate, the range dropped under the walks is recovered as a gap. That gap, like any oldest gap, is declared lost when a good frame would move ``expected`` past ``C + 8192``, and every symbol, walking or not, is then stale until a snapshot restores it.

The window base for a frame is the one that results once every frame, lost interval and snapshot record ahead of it has been applied. A frame whose fit depends on them waits in its FIFO until then, so the frame that triggers the window limit is delivered once the gaps have been declared lost if it then fits. The end of B-wait of a gap whose end lies past the window base plus 8,192 is decided against the same base, so its B-wait ends only once that base is known, and no frame is passed on meanwhile. After the last gap has been declared lost every symbol is stale and no row is left for the scan, so ``C`` and the scan pointer move to ``expected`` once the frame being passed on has ended, in every build. A window base plus 8,192 above 2^64 - 1 counts as 2^64 - 1, so the limit never wraps.

A frame that would open a fifth gap is dropped and counted in the block counter ``NO_ENTRY``. The highest sequence number of such a frame is remembered, hedging stays suppressed until ``expected`` passes it, and its range is opened as a gap as soon as an entry is free.

Session change
--------------

Frames of retired sessions are dropped and counted in ``RETIRED``, and on the recovery stream also in ``LATE_FILLS``. A recovery-stream frame of a session never seen is dropped and counted in ``DROPPED`` and ``LATE_FILLS``. A good frame on line A or B with a session never seen since reset starts a session change: every open gap is declared lost, the old session is retired, ``expected`` restarts at the frame's first sequence number and the frame is delivered. A session change is always a lost interval, even with no gap open. The interval covers every undelivered sequence number of the old session and the new session's numbers below its first frame. The ``LOST_*`` registers keep it with first 0 and last the new session's first sequence number minus one, and keep no interval when that number is 0. It produces a ``SESSION`` record and every symbol becomes stale. The first session after reset is no session change. A heartbeat never starts or changes a session. The block remembers the last four retired sessions. A frame of a session that is neither current nor remembered counts as never seen.

Message normalization
=====================

Type table
----------

The message type is the body byte at ``TYPE_OFF``. Each of the 16 type-table entries holds a valid bit, the type code, an action, a byte order, a bid-side code, a condition code and eight field descriptors. The first valid entry whose code matches gives the message's layout. A message that matches no entry, has a body shorter than ``TYPE_OFF + 1`` bytes, or has an enabled field that extends past its body is of unknown type.

A field descriptor gives an enable bit, a byte offset in the body (0 to 63) and a length of 1 to 8 bytes, so a field may reach byte 70 of the body. The value is read big-endian, or little-endian if the entry says so, zero-extended to 64 bits and then cut to the width of its destination.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Field
     - Name
     - Use
   * - 0
     - locator
     - Looked up in the locator table to give the symbol. Low 32 bits.
   * - 1
     - price
     - Price in price units, or the bid price of a snapshot record. Low 32 bits, unsigned.
   * - 2
     - size
     - Size, or the bid size of a snapshot record. Low 32 bits, unsigned.
   * - 3
     - time
     - Exchange timestamp, 64 bits. The tick is this value shifted right by ``TS_SHIFT``, with zeros shifted in.
   * - 4
     - side
     - For action ``SIDE``, a value (zero-extended) equal to the bid-side code means a bid update, anything else an ask update.
   * - 5
     - ask price
     - Ask price of a snapshot record.
   * - 6
     - ask size
     - Ask size of a snapshot record.
   * - 7
     - condition
     - If enabled and its low byte differs from the entry's condition code, the message is a no-op that consumes its sequence number. It is counted nowhere, and its locator is not looked up. A ``NOOP`` message, and a ``SNAPSHOT`` message in a sequenced frame, are counted nowhere either, even when the locator is not in the table.

A disabled field reads as zero. The actions are ``NOOP`` (0), ``BID`` (1), ``ASK`` (2), ``TRADE`` (3), ``SNAPSHOT`` (4) and ``SIDE`` (5). A ``SNAPSHOT`` type is only meaningful in snapshot frames, and a ``SNAPSHOT`` message in a sequenced frame, or any other type in a snapshot frame, is a no-op.

Normalized message
------------------

After the type table and the locator lookup every message is carried as the normalized message below.

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Field
     - Bits
     - Meaning
   * - sequence
     - 64
     - ``first + i``, or ``N`` for a snapshot record
   * - line
     - 2
     - 0 line A, 1 line B, 2 recovery
   * - symbol
     - 12
     - symbol index from the locator table
   * - action
     - 3
     - ``BID``, ``ASK``, ``TRADE``, ``SNAPSHOT`` or ``NOOP`` (``SIDE`` is resolved)
   * - price
     - 32
     - price, or bid price of a snapshot record
   * - size
     - 32
     - size, or bid size of a snapshot record
   * - tick
     - 64
     - timestamp tick
   * - ask price, ask size
     - 32 each
     - snapshot records only

Replay row
----------

A message logged in the replay buffer is stored at slot ``sequence mod 8192`` as a 128-bit row.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - tick
     - timestamp tick bits 31:0
   * - 63:32
     - size
     - size
   * - 95:64
     - price
     - price
   * - 98:96
     - action
     - ``BID``, ``ASK``, ``TRADE`` or ``NOOP``
   * - 110:99
     - symbol
     - symbol index
   * - 111
     - fill
     - the row was stored by a fill, not appended to a chain
   * - 127:112
     - tag
     - sequence bits 28:13

Snapshot records are never logged. Whether a slot holds a delivered message is known from the sequence state, never from the row, so a row left from before reset is never used.

Symbol lookup
=============

The locator table holds up to 4,096 locators in two banks of 512 sets of 4 ways, and a fully associative stash of 128 entries. A locator ``k`` may be placed in set ``h0(k)`` of bank 0, set ``h1(k)`` of bank 1, or the stash, where

* ``fold(x) = x[8:0] ^ x[17:9] ^ x[26:18] ^ {4'b0, x[31:27]}``,
* ``h0(k) = fold(k)``,
* ``h1(k) = fold({k[15:0], k[31:16]} ^ 32'h5BD1E995)``.

The host places each locator and may move entries between their candidate places. A locator is valid in at most one way of a set and in at most one stash entry. During a move it may be valid in two of its three places, with the same symbol. Two valid places with different symbols are a software error. A lookup finds a locator in whichever of its three places holds it.

Fair value
==========

Each symbol has a state of bid price, bid size, ask price, ask size (32 bits each, unsigned), a fair value ``fv`` (48 bits, unsigned, 16 fraction bits), the last tick (64 bits), the applied point (the sequence number of the last message applied) and valid bits for ``fv`` and the tick. After the reset sweep every field is zero and both valid bits are clear.

The arithmetic below is exact. ``>>`` truncates toward minus infinity, and all products are exact.

Observation
-----------

A ``BID`` message sets the bid price and size, an ``ASK`` message the ask price and size. After a book update the observation ``x`` is the microprice if both sizes are nonzero, and there is no observation otherwise. A ``TRADE`` message leaves the book unchanged and its observation is ``x = price << 16``.

Microprice
----------

With bid ``b``, ask ``a``, bid size ``qb`` and ask size ``qa``:

1. ``S = qb + qa`` (33 bits). ``k`` is the number of leading zeros of ``S`` as a 33-bit value, and ``m = S << k`` (33 bits, bit 32 set).
2. ``i = m[31:22]``, and ``R = RECIP[i]``, where ``RECIP[i] = floor(2^27 / (2049 + 2i) + 1/2)`` (16 bits).
3. ``P = m[32:9] * R`` (40 bits), ``e = 2^40 - P``, ``r1 = (R * e) >> 25``.
4. ``w = min((qb * r1 << k) >> 38, 2^24)``.
5. ``x = (b << 16) + (((a - b) * w) >> 8)``, where ``a - b`` is signed.

Decay
-----

If the tick is valid, ``dt = (tick - last_tick) mod 2^64``. The decay factor is zero if the tick is not valid or ``dt >= 2^30``, and otherwise

* ``a01 = (E0[dt[9:0]] * E1[dt[19:10]] + 2^23) >> 24``,
* ``alpha = (a01 * E2[dt[29:20]] + 2^23) >> 24``,

where ``E0``, ``E1`` and ``E2`` are the host-loaded exp tables of 25-bit entries (value ``2^24`` is 1.0). A host computes ``Ej[n] = round(2^24 * exp(-n * 2^(10j) / tau))``. Entries above ``2^24`` are out of range, and a decay factor above ``2^24`` is taken as ``2^24``.

The tick and the last tick are 64 bits wide, so a symbol that has been quiet for ``2^30`` ticks or more always gets a decay factor of zero, however long the quiet spell.

A replay row keeps only bits 31:0 of the tick (see `Replay row`_). When a message is applied from its replay row, the block restores the upper 32 bits from the newest whole tick it has seen, which is the tick of the last message or snapshot record it handled from a frame rather than from a replay row. The restored tick is the one with the row's low bits that lies within ``2^31`` ticks either side of that tick. It is therefore the message's own tick as long as every message is replayed within ``2^31`` ticks of the newest tick on the feed, and this is an operating condition. It holds when

``2^(31 + TS_SHIFT) > T_gap + T_buf``,

where ``T_gap`` is the longest life of a gap, ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of 2.56 ns, and ``T_buf`` is the longest span of the timestamps of 8,192 consecutive messages (the depth of the replay buffer), both expressed in timestamp units. With nanosecond timestamps, ``TS_SHIFT`` 0 and the reset values of ``REQ_TIMEOUT`` and ``RETRY_LIMIT``, ``T_gap`` is about 153,800 ns, so the condition holds while 8,192 messages span less than about 2.1 s. A longer pause of the whole feed does no harm as long as no message from before the pause is replayed after it. Outside the condition the restored tick can be wrong by a multiple of ``2^32``, and the decay of that message and of the next message of its symbol can differ from the rule above.

Update
------

When a message has an observation ``x``:

* ``fv = (alpha * fv + (2^24 - alpha) * x + 2^23) >> 24`` if ``fv`` is valid, and ``fv = x`` otherwise,
* ``fv`` becomes valid, the last tick becomes the message tick and the tick becomes valid.

Every applied message sets the applied point to its sequence number, whether or not it has an observation. The applied point is zero after the sweep, so a message with sequence number zero is never applied.

A snapshot record sets the book from its bid and ask fields, sets ``fv`` to the microprice if both sizes are nonzero (``fv`` becomes invalid and zero otherwise), sets the last tick from its tick and makes it valid, and sets the applied point to ``N``. While ``fv`` is invalid its stored value is zero, so every record that carries it shows zero.

Per-symbol state and commit
===========================

Symbol states
-------------

Each symbol keeps its state in two banks, and a version bit names the bank that holds committed state. The applied point is part of the state. A message at or below its symbol's applied point only consumes its sequence number and produces no record.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - clean
     - The committed bank is current and nothing is pending.
   * - speculative
     - The other bank holds committed state plus every pending message of the symbol.
   * - poisoned
     - The other bank is invalid. Pending messages wait for the scan and then a walk.
   * - lagging
     - Every pending message is linked on the symbol's chain in order, and a walk is due.
   * - restoring
     - A snapshot set committed state as of ``N``, and the scan applies the symbol's logged messages above ``N``.
   * - stale
     - Not trusted. Its messages are logged but not applied, and it never signals.

After the reset sweep every symbol is clean. If ``CTRL.INIT_STALE`` is set when the first frame after reset is delivered, every symbol is stale instead.

Commit point and scan
---------------------

The commit point ``C`` is the sequence number below which every delivered message is committed. It advances with in-order fills and with the scan, and it stops at the oldest open gap. With no gap open, no scan running and no walk pending, ``C`` equals ``expected``.

The scan applies logged messages to committed state in sequence order, one sequence number at a time, starting at the scan pointer. The scan pointer equals ``C``, except that a restore can move it back below ``C`` (see `Snapshots`_). The scan runs while a real gap is open, and after the last gap has closed until the scan ends. It never passes the start of the oldest open gap and never reads a message of the cut-through frame in flight. At ``C`` it applies a message whose symbol is speculative, poisoned or restoring, and ``C`` moves on with the scan pointer. Below ``C`` it applies a message only when its symbol is restoring, and ``C`` does not move. Every other message is passed over. A message at or below its symbol's applied point changes nothing, so scanning a range again is harmless.

The scan end ``T`` is the highest of these values reached in the current session: one past each fill message that was logged rather than applied, and ``expected`` at each restore. It is the new session's first sequence number after a session change.

Message handling
----------------

The handling of each message depends on how it was delivered and on its symbol's state.

* A message of a cut-through frame is applied provisionally when its symbol is clean. For a symbol in any other state it is logged, and linked when the symbol is poisoned, lagging or restoring.
* A message of a good frame with no real gap open (a held frame drained after B-wait, or a frame that had to be checked first) is applied to committed state when its symbol is clean, and handled as a cut-through message otherwise.
* A post-gap message (beyond an open real gap) of a clean or speculative symbol is applied speculatively, and the symbol becomes speculative. For a poisoned, lagging or restoring symbol it is logged and linked. For a stale symbol it is logged.
* A fill at ``C`` for a clean, speculative or poisoned symbol is applied to committed state, and a speculative symbol becomes poisoned. Any other fill is logged unlinked, and its symbol becomes poisoned unless it is restoring or stale.

When the oldest gap closes and other gaps remain, the scan applies the logged messages of speculative, poisoned and restoring symbols up to the next gap, and ``C`` moves there. When the last real gap closes, every speculative symbol becomes clean at once (a flip) and a ``COMMIT`` record goes out. A gap that closes in B-wait sends no ``COMMIT`` record and is not counted in ``FLIPS``. The scan then continues until the scan pointer has reached both ``C`` and ``T``, and then ends at a point where no cut-through frame is in flight. At its end ``C`` moves to ``expected``. Every poisoned or restoring symbol with a logged message at or above ``T`` then becomes lagging and replays those messages in sequence order (a walk), and every other poisoned or restoring symbol becomes clean. A walk's messages produce ``REPLAY`` records, and a ``SYM_COMMIT`` record when the symbol becomes clean.

Untouched symbols resume hedging within 16 cycles of the record of the message that closes the last gap leaving the record port.

Walk finish
-----------

A walk that has caught up with the live stream finishes within a bound, however often its symbol trades. Let symbol ``X`` be lagging, and let ``F`` be a cut-through frame with a good ``VERDICT`` record and a kept message count ``n`` (value bits 15:0 of that record). If the ``REPLAY`` record of the last message of ``X`` below the first sequence number of ``F`` goes out before the ``VERDICT`` record of ``F``, the ``SYM_COMMIT`` record of ``X`` goes out at most ``2n + 40`` cycles after that ``VERDICT`` record, and ``X`` is clean from that record on. Not counted are the cycles in which ``m_rec_tready`` is low, the 40 cycles after each run of them, and one cycle for each table write accepted in that time. The bound does not apply when a bad ``VERDICT``, ``LOST`` or ``SESSION`` record goes out between the two records. A message of ``X`` that arrives before the ``SYM_COMMIT`` record waits, and the messages behind it wait with it.

Snapshots
---------

A snapshot record is decided at its place in the message order, after every frame forwarded before its snapshot frame. ``N`` is the snapshot frame's sequence number. A record of unknown type or locator, or of a type whose action is not ``SNAPSHOT``, is a no-op and is not counted in ``LATE_SNAPS``. Every other record is handled by the first of these rules that matches.

#. If its symbol is not stale, the record is ignored and counted in ``LATE_SNAPS``.
#. If ``N`` is below ``L``, the highest last sequence number of any lost interval of the current session, the record is late. It is discarded and counted in ``LATE_SNAPS``. The highest, not the one reported last, is compared because gaps can be declared lost out of order. ``L`` is zero after reset, and a session change sets it to the new session's first sequence number minus one, which is the last number of the session change's own lost interval.
#. If ``N`` is older than the oldest message the replay buffer still holds, the record is late, discarded and counted in ``LATE_SNAPS``. The oldest message held, ``O``, is the larger of the first sequence number of the current session and ``H - 8192``, where ``H`` is one past the highest sequence number passed on in the current session (a message of a bad cut-through frame counts, because its row has replaced the message 8,192 below it). ``N`` is older than ``O`` when ``N + 1 < O``, because a message above ``N`` may then have been overwritten. Sequence numbers are compared here, as in the other rules, as unsigned integers, and ``N + 1`` does not wrap. For a snapshot as of ``2^64 - 1`` it is ``2^64``, and that snapshot is never late by this rule.
#. Otherwise the record restores its symbol.

A restore sets the symbol's committed state from the record as described in `Fair value`_, with applied point ``N``, makes the symbol restoring, and sends a ``RESTORE`` record. In the same step the scan pointer moves back to ``N + 1`` if it is above ``N + 1``, so that the messages the symbol logged above ``N`` and below ``C`` are applied by the scan, and ``T`` becomes at least ``expected``, so that every message the symbol logged while it was stale is scanned. A restore with no gap open starts a scan if none is running, and that scan ends as described in `Message handling`_.

A restoring symbol is never speculative, and no flip changes it. Its post-gap, live and cut-through messages are logged and linked, and its fills are logged unlinked, so every message above ``N`` is applied in sequence order by the scan or, after the scan has ended, by a walk. A message of the symbol at or below ``N`` only consumes its sequence number. This covers fills older than ``N`` and, for a snapshot with ``N`` at or beyond ``expected``, the messages up to ``N`` that arrive later.

While the scan pointer is below ``C``, the messages from the scan pointer up are protected by the window limit (see `Window limit and gap entries`_).

The rows above ``N`` are protected from the moment the snapshot frame is passed on, before its records are decided, whatever ``expected`` is at that moment. Until the records have been decided the window base is at most ``N + 1``, so a good frame that ends past ``N + 8193`` waits, fills included. It is then handled against the window base that the records leave: it is passed on if it fits, and otherwise waits while the limit can still rise or is dropped and counted in ``DROPPED``. Records that are ignored or late therefore drop no frame. A snapshot frame with ``N`` equal to 2^64 - 1 protects nothing, because no sequence number lies above its ``N``.

A ``LOST`` or ``SESSION`` record makes every symbol stale, restoring symbols included and whatever their ``N``, and the scan pointer returns to ``C``. Such a symbol needs a new snapshot.

Build without speculation
-------------------------

The ``SFH_NO_SPEC`` build leaves out speculative execution: post-gap messages wait in the replay buffer and the scan applies them after the fill. Every sequence number ends with the same committed value as in the default build, later. ``SPECULATIVE``, ``REPLAY`` and ``SYM_COMMIT`` records never occur, no symbol is ever speculative or lagging, and ``WALKS`` stays zero. Everything not listed here is as in the default build.

* A post-gap message is logged only. If its symbol is clean, the symbol becomes poisoned.
* A message of a poisoned or restoring symbol is logged only, however it was delivered. A fill at ``C`` for a clean or poisoned symbol is applied to committed state, and any other fill is logged as in the default build.
* When the last gap closes, a ``COMMIT`` record goes out as in the default build, although no symbol flips. The scan then runs to ``expected`` (``T`` is not used) and applies the logged messages of poisoned and restoring symbols with ``COMMITTED`` records. At its end ``C`` moves to ``expected`` and every poisoned or restoring symbol becomes clean.
* The scan can end only between frames, at a point where it has reached ``expected``. Once the scan pointer is within 16 of ``expected`` with no frame being passed on, the first message of the next frame is held at the input until the scan has ended. The hold lasts at most 24 cycles, plus one cycle for every cycle in which the record path is stalled, an issue slot is left empty for a host table write, or the corrections of a bad cut-through frame are being sent. Frames wait in the line FIFOs meanwhile.
* A bad cut-through frame is handled as in the default build (``VERDICT`` and ``CORRECTION`` records). Nothing has to be unlinked, because nothing is linked.
* ``STATUS`` bit 5 (walks pending) is set while a scan that has to end runs, that is after the last gap has closed or after a restore, until the symbols it serves are clean.
* The messages from the scan pointer up are protected by the window limit in the way described for a restore: a good frame that would move ``expected`` past the scan pointer plus 8,192 is dropped, counted in ``DROPPED``, and its range is recovered later as a gap.

Records
=======

Every applied message, correction, verdict, commit, walk completion, lost interval, restore and session change produces one 128-bit record.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - sequence
     - message sequence number, or as the kind says
   * - 111:64
     - value
     - fair value after the message (16 fraction bits), or as the kind says
   * - 123:112
     - symbol
     - symbol index, or zero
   * - 127:124
     - kind
     - see below

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Kind
     - Name
     - Meaning
   * - 0
     - ``COMMITTED``
     - A message applied to committed state. Final.
   * - 1
     - ``PROVISIONAL``
     - A message of a cut-through frame, final once the frame's ``VERDICT`` is good.
   * - 2
     - ``SPECULATIVE``
     - A post-gap message applied speculatively. Final at the next ``COMMIT`` unless a later record for the same sequence number replaces it.
   * - 3
     - ``REPLAY``
     - A message replayed by a walk. Final at its symbol's ``SYM_COMMIT``. A walk that a ``LOST`` or ``SESSION`` record interrupts ends there without a ``SYM_COMMIT`` record, and its ``REPLAY`` records before that record are final too.
   * - 4
     - ``VERDICT``
     - End of a cut-through frame. Sequence is the frame's first kept sequence number, value bits 15:0 its kept message count, and value bit 47 is set for a good frame. For a bad frame the count is the number of messages kept by the header count, whether or not they were received. A bad frame can end before any of its messages was sent, and its sequence is then ``expected`` before the frame.
   * - 5
     - ``CORRECTION``
     - Committed fair value of a symbol touched by a bad frame. Sequence is the symbol's applied point.
   * - 6
     - ``COMMIT``
     - The last gap closed. Sequence is ``expected`` at the flip. Symbol zero.
   * - 7
     - ``SYM_COMMIT``
     - A walk finished and the symbol is clean. Sequence is its applied point, value its fair value.
   * - 8
     - ``LOST``
     - A lost interval. Sequence is its first sequence number, value bits 47:0 its length. Every symbol is stale.
   * - 9
     - reserved
     - Never sent. The code is kept so that the other kinds keep their values.
   * - 10
     - ``RESTORE``
     - A snapshot restored the symbol. Sequence is ``N``, value the reseeded fair value.
   * - 11
     - ``SESSION``
     - A session change. Sequence is the new session, value bits 47:0 the new ``expected`` low bits. Every symbol is stale.

The committed value of a sequence number is carried by the last message record (kinds 0 to 3) for it. A ``LOST`` or ``SESSION`` record voids every ``SPECULATIVE`` record that is not yet final, because every symbol is then stale. Per symbol, the committed records are in increasing sequence order. The record stream is backpressured by ``m_rec_tready``. A stalled consumer fills the line FIFOs, which then drop frames that are recovered as ordinary gaps.

Latency
-------

The latency of a frame runs from the cycle its first beat is sampled on the line that delivers its first message to the cycle the record of that message is taken at the record port. It is at most 48 cycles for a frame that finds no gap open or in B-wait and no earlier frame waiting in the line FIFOs, while ``m_rec_tready`` is high. The first frame of a session is not bound to 48 cycles, because it is forwarded only after its end checks.

A B-wait hold delays the frames that arrive during it, and the frames that arrive while the held ones drain queue behind them. Neither group is bound to 48 cycles. Because held frames are forwarded faster than the line delivers new ones, from the frame that reveals the gap on, the latency of each frame of the line is no greater than that of the frame before it until one frame meets 48 cycles. Every later frame of the line then meets 48 cycles until the next gap or stall of the record stream. This holds while the line carries at most one message per cycle and the other line delivers nothing but the missing range and duplicates.

Hedge gate
==========

A hedge is considered for every message record of a clean symbol that becomes final, and for a clean symbol whose suppressed decision is evaluated again. It fires when ``CTRL.HEDGE_EN`` is set, no gap is open or in B-wait, no dropped range is outstanding, and the fair value differs from the symbol's reference by more than its band (``BAND`` table, same scale as ``fv``). The reference then becomes the fair value. A symbol with no reference yet takes the fair value as its reference without a hedge. A provisional decision is held until its frame's verdict. A decision suppressed by a gap or a symbol state sets a pending bit, which is evaluated again when the gate opens for that symbol. A pending decision is evaluated against the symbol's committed fair value, and a newer decision for the symbol replaces it. The committed fair value is the value of the symbol's record with the highest sequence number since its last ``RESTORE`` or ``CORRECTION`` record, and of two records with the same sequence number the later one counts. A ``PROVISIONAL`` record of a bad frame does not count. A symbol keeps its reference through ``LOST`` and ``SESSION`` records and through a restore, so the first evaluation after a restore compares the restored fair value with the reference taken before the loss. While ``CTRL.HEDGE_EN`` is clear, hedge decisions are dropped: no reference is taken, no pending bit is set and ``SUPPRESSED`` is not counted. A hedge leaves one cycle after its decision. The decision is taken before the record reaches the record FIFO, so a hedge can leave up to 24 cycles before the record that caused it, and earlier while the record stream is stalled.

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - value
     - fair value
   * - 59:48
     - symbol
     - symbol index
   * - 60
     - up
     - set when the fair value rose past the band
   * - 63:61
     - reserved
     - zero

Pending decisions
-----------------

The gate opens for a symbol when ``CTRL.HEDGE_EN`` is set, the symbol is clean, every record decided for the symbol before it became clean has reached the gate, and no gap has been open or in B-wait and no dropped range outstanding for 32 cycles. A symbol that was suppressed only by a gap stays clean throughout. Otherwise it becomes clean at the flip (its ``COMMIT`` record), at the end of its walk (its ``SYM_COMMIT`` record), or at the end of the scan for a poisoned or restoring symbol with nothing left to walk.

Every pending decision is evaluated within 16 x N + 4,096 cycles after the gate opens for its symbol, where N is the number of symbols with a pending decision during that time. N is at most 4,096, so no pending decision waits more than 69,632 cycles. The bound holds at any record rate, including a record in every cycle, as long as the gate stays open for the symbol. Pending decisions take at most one gate slot in 16 away from new records while the record rate is that high.

At the ports the bound can be checked from the later of the ``COMMIT`` or ``SYM_COMMIT`` record that makes the symbol clean, the record of the message that closed the last gap, and the APB write that set ``HEDGE_EN``. An evaluation whose fair value is outside the band around the reference produces a hedge. A symbol that becomes clean without a record (a restoring symbol whose scan has ended) is evaluated within the same bound after the next ``COMMIT``, ``SYM_COMMIT`` or ``RESTORE`` record, or after the next time the last gap closes.

Gap requests
============

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - session
     - current session
   * - 127:64
     - first
     - first missing sequence number
   * - 143:128
     - count
     - number of missing messages
   * - 151:144
     - attempt
     - 0 for the first request, then the retry number
   * - 153:152
     - gap
     - gap entry
   * - 159:154
     - reserved
     - zero

Requests leave one at a time from a single output register, and ``m_gap_tdata`` is held while ``m_gap_tvalid`` is high and ``m_gap_tready`` low. The first request of a gap falls due when its B-wait ends, a retry when its timeout expires, and the request of the upper part of a split when the split happens, if the gap's own request was due and not yet sent. When requests of several gap entries are due, the entries are served in round-robin order, starting with the entry after the one loaded last. A due request therefore waits behind at most one request of every other entry, and behind at most one request of an earlier gap that used the same entry number and was still waiting on ``m_gap_tready`` when the entry was reused.

Let K be the longest run of cycles in which ``m_gap_tvalid`` is high and ``m_gap_tready`` is low. Every request is accepted within 5 x (K + 2) cycles of falling due, whatever the other entries do. With ``m_gap_tready`` held high (K = 0) this is 10 cycles. A retry therefore goes out no earlier than ``REQ_TIMEOUT`` cycles and no later than ``REQ_TIMEOUT`` + 5 x (K + 2) cycles after the acceptance of the request before it, extended while a fill frame of the gap is in flight. The bound on the life of a gap under Gaps holds for any K. A sink that never asserts ``m_gap_tready`` receives no further requests, and each of its gaps is declared lost within the bound under `Gaps`_, counted from the end of the gap's B-wait.

Registers
=========

Registers are 32 bits wide. Reads of undefined bits return zero, writes to read-only registers are ignored, and an access to an unmapped address completes with ``pslverr``. Register accesses complete without wait states, except around reset (see `Clock and reset`_). A table write is taken into a one-entry buffer and completes within 64 cycles, because exp table and band writes wait for an empty slot to cross the fair-value pipeline. A second table write while one is pending waits with ``pready`` low.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 12 50

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x53464801
     - Block identifier.
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE`` accepts frames. Bit 1 ``HEDGE_EN`` enables hedges. Bit 2 ``INIT_STALE`` makes every symbol stale when the first frame after reset is delivered.
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 sweep done, bit 1 gap active (open, in B-wait or dropped range outstanding), bits 4:2 open gaps, bit 5 walks pending, bit 6 table write pending, bit 7 session started.
   * - 0x000C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 gap opened, 1 gap lost, 2 session change, 3 late fill, 4 late snapshot, 5 FIFO overflow. Bit 6 is reserved and reads zero.
   * - 0x0010
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enables for ``IRQ_STATUS``. Bit 6 can be written and read back and has no effect.
   * - 0x0014, 0x0018
     - ``SESSION_LO``, ``_HI``
     - RO
     - 0
     - Current session.
   * - 0x001C, 0x0020
     - ``EXPECTED_LO``, ``_HI``
     - RO
     - 0
     - ``expected``.
   * - 0x0024, 0x0028
     - ``COMMIT_LO``, ``_HI``
     - RO
     - 0
     - Commit point ``C``.
   * - 0x0040
     - ``HDR_LEN``
     - RW
     - 20
     - Sequenced header length in bytes, 8 to 32.
   * - 0x0044
     - ``SESSION_OFF``
     - RW
     - 2
     - Session offset in the header.
   * - 0x0048
     - ``SEQ_OFF``
     - RW
     - 10
     - Sequence offset in the header.
   * - 0x004C
     - ``COUNT_OFF``
     - RW
     - 18
     - Message count offset in the header.
   * - 0x0050
     - ``TS_SHIFT``
     - RW
     - 0
     - Timestamp shift for the tick, 0 to 63.
   * - 0x0054
     - ``TYPE_OFF``
     - RW
     - 0
     - Offset of the type byte in the body, 0 to 15.
   * - 0x0058
     - ``BWAIT``
     - RW
     - 470
     - B-wait in cycles, at most 1,024. The line FIFOs hold a B-wait of up to 1,024 cycles at full line rate (see `Line FIFOs`_).
   * - 0x005C
     - ``REQ_TIMEOUT``
     - RW
     - 20000
     - Request timeout in cycles (24 bits).
   * - 0x0060
     - ``RETRY_LIMIT``
     - RW
     - 2
     - Retries after the first request (4 bits).
   * - 0x0080 + 8g
     - ``GROUP_IP[g]``
     - RW
     - 0
     - Group ``g`` (0 to 7) destination IPv4 address.
   * - 0x0084 + 8g
     - ``GROUP_PORT[g]``
     - RW
     - 0
     - Bits 15:0 UDP destination port, bit 31 valid.
   * - 0x0100 + 0x40l + 4c
     - line counter
     - RO
     - 0
     - Counter ``c`` of line ``l`` (0 A, 1 B, 2 recovery). See `Counters`_.
   * - 0x0200 + 4c
     - block counter
     - RO
     - 0
     - Block counter ``c``. See `Counters`_.
   * - 0x0240 + 16j
     - ``LOST[j]``
     - RO
     - 0
     - Lost interval ``j`` (0 newest): words first low, first high, last low, last high.
   * - 0x0300
     - ``LOC_KEY``
     - RW
     - 0
     - Locator for the next table command.
   * - 0x0304
     - ``LOC_DATA``
     - RW
     - 0
     - Bits 11:0 symbol, bit 31 valid.
   * - 0x0308
     - ``LOC_INDEX``
     - RW
     - 0
     - Bits 1:0 way, bits 10:2 set, bit 11 bank, bits 22:16 stash entry, bit 23 selects the stash.
   * - 0x030C
     - ``LOC_CMD``
     - WO
     -
     - Writing a value with bit 0 set writes ``LOC_KEY`` and ``LOC_DATA`` into the entry at ``LOC_INDEX``. This is a table write.
   * - 0x0400 + 0x40t
     - ``TYPE_CTRL[t]``
     - RW
     - 0
     - Type entry ``t`` (0 to 15): bits 7:0 code, 10:8 action, bit 11 little-endian, bits 23:16 bid-side code, bit 31 valid.
   * - 0x0404 + 0x40t
     - ``TYPE_COND[t]``
     - RW
     - 0
     - Bits 7:0 condition code.
   * - 0x0408 + 0x40t + 4f
     - ``TYPE_FIELD[t][f]``
     - RW
     - 0
     - Field ``f`` (0 to 7): bits 2:0 length minus one, bits 8:3 offset, bit 9 enable.
   * - 0x1000 + 4n
     - ``EXP0[n]``
     - WO
     - 0
     - ``E0`` entry ``n`` (bits 24:0). Table write.
   * - 0x2000 + 4n
     - ``EXP1[n]``
     - WO
     - 0
     - ``E1`` entry ``n``. Table write.
   * - 0x3000 + 4n
     - ``EXP2[n]``
     - WO
     - 0
     - ``E2`` entry ``n``. Table write.
   * - 0x4000 + 4s
     - ``BAND[s]``
     - WO
     - 0
     - Hedge band of symbol ``s``, same scale as ``fv`` (32 bits). Table write.

Write-only tables read as zero. Type-table and group-filter registers are flops and take effect in the cycle after the write. A write to the type table while frames are flowing affects messages split after it. Software changes the header offsets and ``HDR_LEN`` only while ``CTRL.ENABLE`` is clear.

Counters
--------

Counters are 32 bits and wrap. They are cleared by reset only.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - c
     - Line counter
     - Counts
   * - 0
     - ``FRAMES``
     - frames received
   * - 1
     - ``BAD_FCS``
     - bad FCS
   * - 2
     - ``IP_HDR``
     - ethertype, IPv4 version, IHL, fragment or protocol errors
   * - 3
     - ``IP_CSUM``
     - IPv4 checksum errors
   * - 4
     - ``UDP_LEN``
     - UDP and IP length errors
   * - 5
     - ``GROUP_MISS``
     - group filter misses
   * - 6
     - ``TRUNC``
     - truncated or oversized frames
   * - 7
     - ``OVERRUN``
     - message lengths past the payload
   * - 8
     - ``COUNT``
     - message count mismatches
   * - 9
     - ``FIFO_OVF``
     - frames cut by a full FIFO
   * - 10
     - ``UNKNOWN_TYPE``
     - messages of unknown type in good frames
   * - 11
     - ``UNKNOWN_LOC``
     - messages with an unknown locator in good frames
   * - 12
     - ``DUPLICATE``
     - frames dropped whole as already delivered. A frame that fails an end-time check is counted only by its ingress, never in ``DUPLICATE``.
   * - 13
     - ``RETIRED``
     - frames of retired sessions
   * - 14
     - ``DROPPED``
     - good frames dropped for the window limit, for a missing gap entry, as late fills inside a lost interval, or on the recovery stream for a session never seen. A frame of a retired session is counted in ``RETIRED`` instead.
   * - 15
     - ``MESSAGES``
     - messages kept and passed on, of good frames only

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - c
     - Block counter
     - Counts
   * - 0
     - ``RECORDS``
     - records accepted on the record stream
   * - 1
     - ``HEDGES``
     - hedges sent
   * - 2
     - ``SUPPRESSED``
     - hedge decisions suppressed
   * - 3
     - ``GAPS``
     - gaps detected
   * - 4
     - ``REQUESTS``
     - gap requests sent, first attempts
   * - 5
     - ``RETRIES``
     - gap requests sent again
   * - 6
     - ``LOST``
     - lost intervals
   * - 7
     - ``LATE_FILLS``
     - recovery-stream frames dropped as late fills (inside a lost interval, of a retired session, or of a session never seen)
   * - 8
     - ``LATE_SNAPS``
     - snapshot records discarded or ignored
   * - 9
     - ``REPLAYED``
     - messages applied by the scan or a walk
   * - 10
     - ``CORRECTIONS``
     - correction records accepted on the record stream
   * - 11
     - ``FLIPS``
     - commits at a last gap closing
   * - 12
     - ``WALKS``
     - walks finished or flipped at a gap (one per ``SYM_COMMIT`` record)
   * - 13
     - ``WINDOW``
     - gaps declared lost by the window limit
   * - 14
     - ``NO_ENTRY``
     - frames dropped for want of a gap entry: a frame that would open a fifth gap, or a fill of the middle of a gap that spans more than 8,192 sequence numbers when no entry is free
   * - 15
     - ``SESSIONS``
     - session changes

Reset and sweep
===============

After reset the block clears the locator table, the symbol state banks, the chain pointers, the hedge state and the exp tables by a sweep of 4,096 cycles. During the sweep, line beats are ignored and not counted, ``s_r_tready`` is low, and table writes wait. Register accesses work. ``STATUS.SWEEP_DONE`` is set when the sweep ends, and frames are accepted from the first cycle after that when ``CTRL.ENABLE`` is set. A frame already in progress when the sweep ends or when ``ENABLE`` is set is ignored up to its last beat. A frame whose first beat is accepted is received to its last beat even if ``ENABLE`` is cleared meanwhile. While ``ENABLE`` is clear after the sweep, ``s_r_tready`` is high and recovery frames are ignored and not counted.

Where two requests meet
=======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB locator write and a lookup of the same set
     - A lookup issued before the write completes sees the old entry, and every later lookup sees the new one. A locator being moved must be written to its new place before its old place is cleared.
   * - APB exp table or band write and a message of a symbol using it
     - The write takes one free filter slot. Messages before it use the old value, messages after it the new one.
   * - APB type-table write and a message being split
     - The message uses the entry as it was when its type byte was looked up.
   * - Line A and line B deliver the same sequence number
     - The first to be forwarded is delivered, the other is trimmed. When both are ready in the same cycle, line A goes first.
   * - A fill and a live frame both ready
     - Frames are forwarded one at a time, in the order of this priority: the recovery stream, then line A, then line B, except that a line holding the cut-through continuation of ``expected`` goes first.
   * - A flip and a message of the same symbol
     - The flip takes effect at one point of the message stream. Messages before it see the symbol speculative, messages after it see it clean.
   * - A gap declared lost while a fill for it is being forwarded
     - The timeout is not checked for a gap while a frame filling it is being forwarded, so the fill completes first.
   * - Two messages of one symbol in consecutive cycles
     - The second sees the state written by the first. The block takes one message per cycle at any spacing.
