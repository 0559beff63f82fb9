=======
Ingress
=======

``sfh_ing`` receives the frames of one line, checks their headers, writes the message area of every accepted frame into the line's frame FIFO and presents the oldest frame to the arbiter as a head descriptor. It is instantiated three times: line A (``LINE`` 0), line B (``LINE`` 1) and the recovery stream (``LINE`` 2). The recovery instance applies backpressure on ``s_tready``, and the line instances never do.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``sfh_ing``
     - Frame boundaries, beat pipeline, descriptor push, end-of-frame checks, counter pulses, recovery backpressure
   * - ``sfh_ing_hdr``
     - Header capture, header checks, IPv4 checksum, group filter, frame layout, sequenced-header fields
   * - ``sfh_ing_walk``
     - Walk of the 2-byte length prefixes, overrun and message count
   * - ``sfh_ing_store``
     - Realignment of the message area into 16-byte words, the two frame FIFO banks
   * - ``sfh_ing_desc``
     - Descriptor FIFO on an ``sfh_ram_1r1w``, word reservation, end status and written words

Pipeline
========

A beat taken in cycle 0 is held in the stage 1 registers in cycle 1. Stage 0 logic works on the ports, and stage 1 logic on the stage 1 registers.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Work
   * - 0
     - Frame boundary and beat index, acceptance at the first beat, sequenced-header window capture (beats 5 to 9), per-lane payload limits for the walk, and the beat's place in the message area (first group, last payload beat, header end).
   * - 1
     - Header capture (beats 1 to 5), checksum accumulation, realignment and frame FIFO write, descriptor push at the header's last beat, length walk, truncation check.
   * - 2
     - Written words visible on ``hd_avail``. End of frame evaluated, counter pulse and entry status registered.
   * - 3
     - ``line_evt`` pulse and ``hd_done``/``hd_good`` of the frame visible.

A word completed by the beat of cycle 0 is written at the end of cycle 1 and counted in ``hd_avail`` from cycle 2. The arbiter can raise ``rd_en`` in cycle 2 and has the word on ``rd_data`` in cycle 3, which meets the budget of 3 cycles. The end status of a frame is visible in cycle 3 after its last beat, one cycle after its last word, so a frame reported good always has every word written.

Frame acceptance
================

Frame boundaries are tracked from reset on every beat that is taken, whether or not frames are accepted. A frame is accepted when ``cfg_enable`` and ``sweep_done`` are both set at its first beat, and it is then received to its last beat even if ``cfg_enable`` is cleared meanwhile. Beats of a frame that is not accepted are ignored and not counted.

On the recovery stream ``s_tready`` is low while ``sweep_done`` is clear, which covers reset and the sweep. It is also low at the beat that completes the sequenced header when the frame's words or a descriptor entry are not free, and stays low until they are. A frame whose header check has already failed is not held. While ``cfg_enable`` is clear after the sweep, ``s_tready`` is high and recovery frames are ignored.

Header checks
=============

Beats 1 to 5 (frame bytes 8 to 47) hold every field that is checked, for both the untagged and the tagged layout. The checks are evaluated from these registers, and a check fails only on bytes that have arrived, so a short frame is classified on what it carried.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Condition
   * - ``IP_HDR``
     - Ethertype neither 0x0800 nor 0x8100, inner ethertype of a tagged frame not 0x0800, first IPv4 byte not 0x45, MF or fragment offset set, protocol not 17
   * - ``IP_CSUM``
     - One's complement sum of the ten header words not 0xFFFF
   * - ``UDP_LEN``
     - UDP length not IPv4 total length minus 20, over 1,480 or under 8 + ``cfg_hdr_len``
   * - ``GROUP_MISS``
     - Lines A and B only, destination address and port match no valid group

The checksum is accumulated per beat over the header words (a 20-bit sum) and folded once when it is checked. Because the sum of ten words is below 0xA0000, a single fold equals 0xFFFF exactly when the header is correct.

The sequenced-header fields are read from a 40-byte window (frame bytes 40 to 79) at the offsets from ``cfg_session_off``, ``cfg_seq_off`` and ``cfg_count_off``, shifted by the 802.1Q tag. The window index of each field is registered from the configuration, so the field extraction in the push cycle is a byte multiplexer only.

Descriptor push and reservation
===============================

The header's last byte is frame byte ``41 + tag + HDR_LEN``, in beat 6 or later. In stage 1 of that beat the descriptor is pushed if no header check failed and the frame fits. The frame's words, ``ceil((total length - 28 - HDR_LEN) / 16)``, are reserved at the push, starting at the FIFO tail, and returned whole when the arbiter pops the entry. On lines A and B a frame that does not fit (words or descriptor entry) is not pushed and none of its bytes is written. It is counted in ``FIFO_OVF`` at its end unless a bad FCS takes precedence.

The descriptors are kept in an ``sfh_ram_1r1w`` whose entry holds the descriptor, the good bit and the written words. The entry is written at the push, and written again whole at the end of the frame with its end status, from a copy of the descriptor kept in flops. The two writes never meet, because the next frame's push comes at its beat 6 or later, at least six cycles after the end status. The frame being received keeps its written words in a register, and ``hd_done`` is low exactly while the head entry is that frame. Only the entry of the frame being received is updated, so the head entry keeps its status while later frames arrive.

The RAM is read every cycle at the entry that will be the head in the next cycle. When that entry is written in the same cycle, the RAM returns the old word, so the written word is forwarded from a register instead. A descriptor pushed into an empty FIFO is therefore on ``hd_*`` in the next cycle, as with a FIFO in flops, and the cut-through latency is unchanged.

When ``hd_pop`` releases the entry of the frame still being received, its words return to the free space at once and the writes of its remaining beats are suppressed. The frame is still walked and counted at its end.

Message area
============

The message area starts at frame byte ``S = 42 + tag + HDR_LEN`` and ends before ``E = 14 + tag + total length``, so Ethernet padding is never written. Message byte ``8g`` to ``8g + 7`` forms group ``g``. With ``S`` not a multiple of 8, a group takes its first bytes from the previous beat and the rest from the current one, a funnel shift by ``S mod 8``. Steady state writes one group per beat, so two beats fill a 16-byte word.

In the beat holding the last payload byte two groups can complete: the group formed with the previous beat, and a last group lying wholly in this beat. They may belong to different words. The frame FIFO is therefore built as two ``sfh_ram_1r1w`` banks of 64 bits, even groups in the low bank and odd groups in the high bank, each with its own write port. A read returns both banks at one address as one 128-bit word. Bytes of a word past the message area are undefined.

The read address from the arbiter has ``SFH_FIFO_ADDR_W`` (9) bits and wraps at 512 words, which is smaller than the line FIFO. The arbiter reads only the head frame, and a frame has at most 92 words, so the ingress restores the upper address bit from the head frame's start: it is the start's upper bit, incremented when the 9-bit address is below the start's low bits.

FIFO sizes
==========

.. list-table::
   :header-rows: 1
   :widths: 22 16 16 46

   * - Instance
     - Descriptors
     - Words
     - RAM wrappers
   * - line A, line B
     - 256
     - 1,024
     - descriptors 256 x 181, frame FIFO 2 x (1,024 x 64)
   * - recovery
     - 16
     - 512
     - descriptors 16 x 180 (flops), frame FIFO 2 x (512 x 64)

The sizes are set in ``sfh_params.vh`` (``SFH_LINE_*`` for lines A and B, ``SFH_FIFO_WORDS`` and ``SFH_DESC_DEPTH`` for the recovery stream). A descriptor entry is 1 snapshot bit, 64 session bits, 64 sequence bits, 16 count bits, 11 payload bits, the start address (10 bits on the lines, 9 on the recovery stream), 7 word-count bits, the good bit and 7 written-word bits. The recovery stream applies backpressure, so its FIFO only has to keep a frame in flight while the next one arrives.

The line FIFOs are sized for the B-wait hold at full line rate, a beat in every cycle with no idle cycle between frames.

* The shortest frame that reaches the FIFO has 14 bytes of Ethernet header, 20 of IPv4, 8 of UDP, the shortest sequenced header of 8 bytes and one message with an empty body (2 bytes), 52 bytes in 7 beats. No frame is pushed before its beat 6, so every descriptor stands for at least 7 beats. With the reset ``HDR_LEN`` of 20 and 16-byte messages the shortest frame is 80 bytes in 10 beats.
* The longest frame is 1,522 bytes in 191 beats. Its message area is at most 1,472 - 8 = 1,464 bytes, or 92 words.
* A frame of ``w`` words has a message area of at least ``16(w - 1) + 1`` bytes and so at least ``2w + 5`` beats. A frame of ``b`` beats never takes more than ``(b - 5) / 2`` words, fewer than one word per two cycles.

The hold lasts from the first beat of the frame that opens the gap to the pop of that frame after B-wait. It is made up of that frame (191 cycles at most), its end status and the gap opening (7), ``BWAIT`` (1,024 at most), the frame of another line that the arbiter may be forwarding when B-wait ends (97), and the selection and reading of the held frame (97). This is ``BWAIT`` plus about two maximum frames, 1,416 cycles, taken as 1,424. The frames held at its end are every frame pushed within it:

* descriptors: one per 7 beats, ``floor((1,424 - 7) / 7) + 1 = 203``, against 256,
* words: fewer than ``(1,424 - 7) / 2 = 708`` for the frames received whole, plus up to 92 for the last frame, whose words are reserved at its header, 800 against 1,024. Maximum frames alone fill ``8 x 92 = 736`` words.

For comparison, 16 descriptors hold only 112 cycles of shortest frames, and 512 words hold about 850 cycles of long frames, which would limit ``BWAIT`` to about 450.

After the hold the arbiter forwards a held frame of ``w`` words in ``w + 5`` cycles, against the ``2w + 5`` beats or more that the line took to deliver it, so the backlog drains as long as the message path keeps up (one message per cycle). With shortest frames it drains by one frame every 42 cycles, so a full backlog of 203 frames takes about 8,500 cycles. The sizing covers one hold that starts with an empty FIFO. A second hold that starts before the backlog of the first has drained can still overflow.

Length walk
===========

The walk keeps the frame position of the next length prefix. Prefixes are at least two bytes apart, so a beat holds at most four. For every lane the next prefix position and the overrun test (``L > E - position - 2``) are formed in parallel from thresholds registered in stage 0, and four multiplexer steps then follow the chain through the beat. A prefix whose first byte is the last lane is carried to the next beat as a half prefix. A prefix at ``E - 1``, or one whose body ends past ``E``, is an overrun, and the walk stops there.

End of frame
============

A frame is counted in ``FRAMES`` and at most one other counter, in the order of the drop rules, two cycles after its last beat.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Counter
     - Condition at the end of the frame
   * - ``BAD_FCS``
     - ``s_tuser[0]`` on the last beat
   * - ``FIFO_OVF``
     - Lines A and B, the frame did not fit at its header
   * - ``TRUNC``
     - The frame ended before its sequenced header was complete or before ``E``, or is over 1,522 bytes
   * - ``OVERRUN``
     - The walk found an overrun
   * - ``COUNT``
     - The number of messages walked differs from the header count

The end status of a pushed frame is good when none of these applies. The header checks passed at the push.

Hazards
=======

The next frame can start in the cycle after a last beat. Every register read by the end-of-frame evaluation is written only from stage 1. The next frame's first beat reaches stage 1 in cycle 2 at the earliest and its writes take effect at the end of that cycle, so the evaluation in cycle 2 always sees the finished frame. The window and the derived frame layout registers are written from beat 5 and beat 1 onward, after the frame that used them has ended.

The derived layout registers (message start, header end beat, payload end, words) follow the captured header one cycle later. The first beat that uses them is beat 4 or later, by which time they hold the current frame's values. Emission of message groups is also qualified by the start beat, so a stale layout from the previous frame cannot write.

Reset
=====

Every control flop is reset by ``rst_n``: frame tracking, stage 1 valid bits, the walk, descriptor pointers and count, free words, the written words of the current frame, the forwarding flag and the counter pulses. Beat data, the header window, the descriptor copy, the descriptor RAM and the frame FIFO banks are not reset, because each is qualified by a valid bit or by the descriptor state. No RAM of this unit needs the sweep.

Configuration
=============

``HDR_LEN`` must be 8 to 32 and the header fields must lie inside the header, as the register description requires. The push timing relies on the header ending in beat 6 or later. The header offsets and ``HDR_LEN`` may change only while ``CTRL.ENABLE`` is clear.
