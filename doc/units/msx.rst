Message splitter (sfh_msx)
==========================

The splitter cuts the message area of each frame into messages, decides from the keep intervals which of them are passed on, extracts the fields of every kept message with the type table, and emits one item per message or marker. It is built from a walker (``sfh_msx_walk``), which finds message boundaries and issues tokens, and an extraction pipeline (``sfh_msx_ext`` with eight ``sfh_msx_field`` extractors).

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - word ring (most recent frame words)
     - 8 x 128
     - flops
   * - frame context (line, first sequence number, count, keep intervals)
     - 4 x 267
     - ``sfh_fifo``, pushed with the first word of a frame
   * - frame end (end position, next frame's first word)
     - 4 x 22
     - ``sfh_fifo``, pushed with the last word of a frame or with the ``FRAME_END`` of a frame cut short
   * - end of the open frame (position after the last byte received)
     - 13
     - flops
   * - markers (marker word, word tag)
     - 4 x 137
     - ``sfh_fifo``
   * - long message window
     - 768 + 4 + 7 + 13
     - flops

Words are numbered modulo 512 in arrival order, markers excluded. A byte position is the word number times 16 plus the byte lane (13 bits), and every comparison between positions is made on their difference, so the numbering may wrap.

Walker
------

The walker holds the position of the next message's length prefix and the index of that message in its frame. Every cycle it reads the two length bytes at that position from the ring and decides in the same cycle, with the frame end from the head of the frame-end FIFO once it is known:

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - fewer than 2 bytes left in the frame
     - go to the next frame
   * - the message runs past the frame end
     - drop it and go to the next frame
   * - body of at most 72 bytes, all received
     - take the message, issue it if kept, move to its end
   * - body over 72 bytes, first 72 bytes received
     - copy the window into the long message registers
   * - long message, all bytes received
     - take it from the long message registers

A taken message whose end is the frame end, or one byte short of it, also moves the walker to the next frame in the same cycle. A message that is not kept is taken without a token and does not wait for the output. The walker therefore retires one message per cycle, and a frame change costs no cycle when the last message ends the frame.

A bad cut-through frame that was cut short ends at its last written word, and then no word of it carries ``frm_last``. The splitter notes whether a frame is open on its input and the position after the last byte received, counted with ``frm_bytes`` of the last word. A ``FRAME_END`` marker that arrives while a frame is open pushes that position as the frame end. The walker then treats a message that runs past it as running past the frame end, drops it and moves to the next frame. Without this the walker would keep the frame's position and index and read the next frame's messages as the rest of it. The end is not rounded up to the word, because the bytes past ``frm_bytes`` in the ring are stale and would be read as messages.

The window is 72 bytes rather than 64 because a field may start at offset 63 and run for 8 bytes. Bytes of the window past the body are never used, because a field that reaches past the body makes the message of unknown type.

Length loop timing
~~~~~~~~~~~~~~~~~~

The loop from the position register through the 2-byte ring read, the 11-bit length add and the next-position multiplexer is the critical path of the unit. The comparisons against bytes received, frame end and marker tag are made between the length and differences that depend only on registers, so they run in parallel with the add rather than after it.

Input flow control
~~~~~~~~~~~~~~~~~~

``frm_ready`` is a function of registers only. A word is taken while fewer than 8 words lie between the oldest word the walker may still need and the next word, and while the three side FIFOs have room. The oldest word needed is the word of the walker position, or, while a long message waits for its end and the frame end is not yet known, the word where the next message starts. A length of 2,048 or more can never end inside a frame, so the ring is not held for it. Once the frame end is known the walker resolves the long message within a cycle.

Markers
-------

Every marker is tagged with the number of words received before it. A marker item carries line 0, because ``frm_line`` is defined only with a word and can already belong to the next frame while a marker waits on the input. The marker at the head of its FIFO is issued unless the walker holds a message that ends in a word before the tag, or is about to drop the rest of a frame when the next frame starts before the tag. A message whose length is not yet known ends at or after the tag, because every word before the tag has been received. A marker takes the token slot ahead of any message, so a message never overtakes a marker that it does not precede.

Extraction pipeline
-------------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - ring
     - word written into the ring
   * - 1
     - ``_s1``
     - walker issues a token: six raw words, body offset, saturated length, keep class and gap, first and last flags
   * - 2
     - ``_s2``
     - window aligned to the body (16:1 byte shift), type byte read at offset plus ``TYPE_OFF``, 16 code compares, first match registered with its descriptors, low 32 bits of the sequence number added
   * - 3
     - output
     - eight fields read (64:1 byte select, byte order, length mask), length checks, tick shift, action, high sequence bits, item and counter pulses registered

An item is valid in the fourth cycle after the word holding a message's last byte is taken, which meets the budget of 4 cycles. The type entry is registered in stage 2, so a message uses the entry as it was when its type byte was looked up.

The tick is the 64-bit time field shifted right by ``TS_SHIFT`` in the output stage and is carried whole in the item.

The sequence number is ``frm_first_seq`` plus the index, or ``frm_first_seq`` alone for class ``SNAP``. The 64-bit add is split into the low half in stage 2 and the carry into the high half in the output stage.

The action is resolved in the order below, and the first rule that applies gives it.

#. A message of unknown type (no match, a body shorter than ``TYPE_OFF`` + 1, or an enabled field past the body) is ``NOOP`` with flag ``UNKNOWN_TYPE``.
#. A message whose enabled condition field has a low byte other than the entry's code is ``NOOP``.
#. In class ``SNAP`` a ``SNAPSHOT`` type keeps its action and any other type is ``NOOP``.
#. Outside class ``SNAP`` a ``SNAPSHOT`` type is ``NOOP``.
#. ``SIDE`` becomes ``BID`` when the whole side field equals the bid-side code, and ``ASK`` otherwise.
#. ``BID``, ``ASK`` and ``TRADE`` are kept, and ``NOOP`` and the unused codes 6 and 7 give ``NOOP``.

FIRST is set on the first kept message the walker takes in a frame. LAST is set on the message whose index is the highest kept index of the frame's intervals, or the last index below ``frm_count``. A message with an index at or beyond ``frm_count`` is not kept.

Flow control
------------

The output register, stage 2 and the token register hold together while ``out_valid`` is high and ``out_ready`` is low. The walker issues no token during such a stall, but it still drops messages that are not kept and copies long windows. ``MESSAGES`` and ``UNKNOWN_TYPE`` are pulsed for the item's line in the cycle after the item is loaded, once per item.

Items of class ``PROV`` belong to a cut-through frame and are not pulsed when they pass. They are counted in two frame registers, which the frame's ``FRAME_END`` marker clears. A good verdict first adds them to owed counts of the marker's line, and each owed count pulses its counter in every cycle in which the line has no item of its own to count. Only one cut-through frame is in flight, and each of its messages takes a cycle in which no other item of the line is counted, so an owed count never exceeds the messages of one frame. Each of the two counts is an instance of ``sfh_cut_through_count``, which holds the frame register and one owed count per line.

Reset
-----

Reset clears the ring count, the walker position and state, the FIFO pointers and the valid bits of the pipeline. The ring, the long window and the pipeline data registers are not reset, because each is qualified by a valid bit or a count.

Checker
-------

``sfh_msx_chk`` asserts the handshakes on both sides (``frm_line`` held only under a word), one token per cycle and none during a stall, FIFO push and pop rules, that an issued message ends inside its frame, that markers keep their place among messages by end word, and that sequence numbers rise within a frame. It also asserts that every frame started before a ``FRAME_END`` has its end once the marker is taken, and that no message of a frame is issued after the frame's ``FRAME_END``.

Unit testbench
--------------

``make unit-msx`` drives the splitter alone with frames cut short inside a message, inside a length prefix, at a word boundary and at a message boundary, each followed by a whole frame, with the bound checker in place. The type table is empty, so every kept message comes out as a ``NOOP`` item with its sequence number. The testbench expects exactly the messages that lie wholly inside the bytes received, each ``FRAME_END`` in its place, and four frames closed by their ``FRAME_END``.
