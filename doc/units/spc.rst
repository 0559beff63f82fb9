Speculation controller (sfh_spc)
================================

The speculation controller owns the commit point ``C``, the per-symbol states, the version bit ``ver`` and the provisional bit of every symbol, the replay buffer and the per-symbol chains. It turns each item from the locator lookup into at most one fair-value item, resolves the physical banks of that item, and fills every free fair-value slot with scan or walk items. The replay scheme follows the recovery queues of "Architecture of the Atlas Chip-Multiprocessor: Dynamically Parallelizing Irregular Applications", section 3.1.5: messages beyond an unresolved gap run speculatively, the buffer records what was speculated, and when the gap resolves only the dependent symbols are re-executed through producer-consumer links and committed in order.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - symbol state, ``ver``, provisional bit, chain valid bit, walking bit
     - 4,096 x (3 + 1 + 1 + 1 + 1)
     - flops, so bulk changes take one cycle
   * - replay buffer
     - 2 banks x 4,096 x 128 (even and odd slots)
     - ``sfh_ram_sp`` each
   * - link store (next slot of each linked row)
     - 8,192 x 13 for the candidate, 8,192 x 14 for the chase (the link and whether it points to a higher slot)
     - ``sfh_ram_1r1w`` each, written together
   * - chain pointers (head and tail slot)
     - 2 copies x 4,096 x 26
     - ``sfh_ram_1r1w`` each, written together
   * - touched symbols of the cut-through frame
     - 512 x 12
     - ``sfh_ram_1r1w``
   * - undo log of the cut-through frame (symbol, old tail, old chain valid)
     - 512 x 26
     - ``sfh_ram_1r1w``
   * - sequence mirror (``expected``, four gap entries)
     - 64 + 4 x (2 + 64 + 16)
     - flops
   * - scan pointer, scan end, lowest restorable ``N + 1``
     - 3 x 64
     - flops
   * - first sequence number of the cut-through frame
     - 64
     - flops
   * - read-ahead copies of the state bits (input item, replay candidate)
     - 2 x (3 + 1 + 1 + 1)
     - flops
   * - registered offsets, compare bits, steps and the moved bits
     - 5 x 3 + 4 + 6
     - flops

A message of sequence ``n`` occupies slot ``n mod 8192``, in the even bank when ``n`` is even. The fill bit of a row is set for every message of class ``FILL``. One copy of the chain pointers is read for the input item and the other for the replay candidate, so both are exact in the cycle they are decided. Both reads are made in the read-ahead stage (see `Read-ahead stage`_). The first copy of the link store is read the same way for the replay candidate, and the second copy is read by the walk contexts as they chase their chains. Whether a slot holds a delivered message is decided from the sequence mirror: a slot is valid when ``C <= n < expected`` and ``n`` lies in no open gap. Every message, including a no-op, writes its row, so a valid slot never holds an older message.

A row keeps bits 31:0 of the message tick. An item applied from a row goes out with those bits, zeros above them and ``fvi_tick_low`` set, and ``sfh_fv`` completes the upper half from the newest whole tick (see the fair-value unit document, section Tick). Every other item carries the whole 64-bit tick, which the item holds in two halves at ``SFH_ITEM_TICK_LSB`` and ``SFH_ITEM_TICK_HIGH_LSB``.

Decision stage
--------------

The decision stage decides at most one candidate a cycle, in this order: a correction or undo entry while a bad verdict is unwound, the input item, the replay candidate, and the end of the scan. An input item is registered on arrival and decided in the next cycle, so its fair-value item leaves two cycles after ``in_valid``. Bulk operations (verdict flips, the last-gap flip, lost intervals and session changes) act on every symbol's flops in the cycle their marker reaches this stage, so items before the marker see the old states and items after it the new ones. Items already issued carry their physical banks, and the fair-value pipeline forwards on symbol and physical bank, so a flip never redirects an item in flight.

The stage is not split further. A second decision stage would need the state write, the chain append and the mirror step of the decision ahead of it, and the bulk changes must divide the items at a marker exactly. Reading a stage ahead with the write of the same cycle forwarded (see `Read-ahead stage`_) keeps one decision per cycle, so the input is still taken at one item per cycle, and keeps that ordering.

.. list-table::
   :header-rows: 1

   * - Class
     - Symbol state
     - Action
   * - PROV
     - clean
     - ``APPLY`` reading the other bank if the provisional bit is set and the committed bank otherwise, writing the other bank, kind ``PROVISIONAL``, hedge class 2. Set the provisional bit and push the symbol on the touched list on its first message.
   * - PROV
     - poisoned, lagging, restoring
     - Row linked on the chain, old tail pushed on the undo log. No fair-value item.
   * - PROV, LIVE, POST, FILL
     - stale
     - Row written only.
   * - LIVE
     - clean
     - ``APPLY`` on the committed bank in place, kind ``COMMITTED``, hedge class 1.
   * - LIVE
     - poisoned, lagging, restoring
     - Row linked on the chain.
   * - POST
     - clean
     - ``APPLY`` reading the committed bank and writing the other bank, kind ``SPECULATIVE``, hedge class 3. Row linked, symbol speculative.
   * - POST
     - speculative
     - ``APPLY`` on the other bank, kind ``SPECULATIVE``, hedge class 3. Row linked.
   * - POST
     - poisoned, lagging, restoring
     - Row linked on the chain.
   * - FILL at ``C``
     - clean, speculative, poisoned
     - ``APPLY`` on the committed bank in place, kind ``COMMITTED``, hedge class 3. A speculative symbol becomes poisoned. ``C`` advances.
   * - FILL otherwise
     - any but stale
     - Row stored unlinked with its fill bit. The symbol becomes poisoned unless it is restoring.
   * - FILL
     - lagging
     - Held at the input until the symbol's walk has flipped or stopped at the oldest gap.
   * - any class, no-op
     - any
     - Row written only. A no-op fill at ``C`` advances ``C``.
   * - SNAP
     - stale, ``N + 1`` not below the restore bound
     - ``SNAP`` on the committed bank, kind ``RESTORE``, hedge class 0. The symbol becomes restoring. See `Restores`_.
   * - SNAP
     - any other
     - Counted in ``LATE_SNAPS``. A record of unknown type or locator, or of another action, is dropped without a count.

Read-ahead stage
----------------

Every candidate is decided in the decision stage from registers that were loaded in the cycle before, the read-ahead stage. In that cycle the state bits of the candidate's symbol are read from the flops, its chain pointers are read from the pointer RAM, and its sequence numbers are compared with the commit mirror. The decision stage therefore contains neither the 4,096-way state multiplexer nor the pointer forwarding compare, and it compares no full sequence number. Three narrower compares remain in it: the chain tail from the pointer RAM against the slot of a finish step or scan row (13 bits), the head of an undo entry against the rejected frame (13 bits), and the symbol of a held live item against the closing walk contexts (12 bits, from registers).

.. list-table::
   :header-rows: 1

   * - Copy
     - Read address
     - Reloaded
   * - input item
     - the symbol of the item on the input, the symbol in the input register in the cycle after an undo burst, and the burst's next symbol while a burst runs
     - when an item is loaded, in every burst cycle and in the cycle after a burst
   * - replay candidate
     - the symbol of the queue head, or of the read-stage entry when the queue is empty
     - when the candidate register takes a new entry

Neither address of a state copy depends on the decision of the same cycle. Only the final choice between a reloaded and a kept copy does. The burst reads the copy for each of its own entries, so the item in the input register is read again in the cycle after the burst and waits for that cycle.

A copy is loaded with the value that the flops of its symbol take at the end of the cycle, not with their present value. The next-state logic of a symbol is one function, used for every symbol's flops and for both read ports. The state write of the decision made in the same cycle reaches the copy when its symbol equals the read address, and every bulk change of that cycle (verdict flip, provisional clear, last-gap flip, stale, scan end) reaches it as it reaches the flops. A copy that is kept passes through the same function every cycle with its own symbol. The copy thus equals the flops of its symbol in the cycle its candidate is decided, which the bound checker asserts for every decidable input item, undo entry and replay candidate. A candidate read a stage ahead therefore sees a flip, a bad verdict, a lost interval or a scan end decided in the cycle of its read, and a write of its own symbol decided in that cycle.

The chain pointer RAM is read again in every cycle for the item that the input register holds in the next cycle: the item on the input when it is loaded, otherwise the item already in the input register, and the burst's next symbol while a burst runs. A held item, such as one waiting for an empty table-write slot, for ``out_accept`` or behind a closing walk, therefore reads its own pointers in the cycle before every decision attempt. The candidate's pointer read likewise uses the symbol that the candidate register holds next. Both addresses depend on the decision of the same cycle, because each RAM has one read port. The pointer write of the read cycle is compared with the read address in that cycle and the result is registered, so the decision stage selects between the RAM output and the forwarded write with a registered select. The bound checker compares the pointers used by every input message, undo entry and replay candidate of a symbol with a chain against its own copy of the pointer RAM.

Sequence compares
-----------------

A sequence number ``x`` that the decision compares with a mirror register ``R`` is subtracted from it in the read-ahead stage, from registers and in 65 bits so that the sign is exact for any two sequence numbers, and the difference ``x - R`` is registered saturated to -4..3. This is the registered offset. The commit point and the scan pointer advance by at most one per decision, and each decision registers that step (0 or 1). The decision compares the offset with the step, which gives the compare of ``x`` with the present value of ``R`` in 3 bits. Because the step is 0 or 1, the saturated values decide every compare exactly, so a snapshot record whose ``N`` lies far from ``C`` compares correctly.

.. list-table::
   :header-rows: 1

   * - Compare in the decision
     - Registered in the read-ahead stage
     - Narrow compare
   * - message or marker at ``C`` (``at_commit``)
     - ``c_off``: sequence of the message or marker less ``C``
     - ``c_off`` equal to the step of ``C``
   * - lost interval starting at or below ``C``
     - ``c_off``
     - ``c_off`` not above the step of ``C``
   * - ``N + 1`` below the scan pointer (restore moves the scan back)
     - ``s_off``: ``N`` less the scan pointer
     - ``s_off`` less the scan step at most -2
   * - ``N + 1`` below the restore bound
     - ``N + 1`` below the bound, below the written row's ``n - 8191``, and below the first row's ``n``, one bit each
     - one bit chosen by the registered kind of row write
   * - scan candidate at the scan pointer
     - ``r_off``: candidate sequence less the scan pointer
     - ``r_off`` equal to the scan step
   * - scan pointer behind ``C``
     - ``lag``: ``C`` less the scan pointer, saturated at 3
     - ``lag`` plus the step of ``C`` less the scan step not zero
   * - walk row at or beyond the oldest real gap
     - candidate sequence at or above the start of any open gap, or all ones with no gap open
     - the registered bit and the present gap bits
   * - scan pointer below ``T`` (scan left to do)
     - ``t_off``: scan pointer less ``T``
     - ``t_off`` plus the scan step negative

The candidate sequence is taken for the entry the candidate register holds next, both for a new entry and for a kept one, and the decision chooses. The offset of the input item is taken likewise for the item on the input and for the item in the input register.

The beyond bit compares each candidate with the start of every open gap at once and ORs the results, which equals a compare with the oldest start and leaves one 64-bit compare on the path. The start of the oldest open gap, which limits the scan, is registered in ``sfh_spc_mirror`` in the same way: every open gap start is compared with every other, and the starts not above any other are ORed, because equal starts give the same value. The bound checker compares both the beyond bit and the registered start in every cycle with a walk through the gaps in turn.

Every other change of ``C``, the scan pointer or the restore bound is a jump: a ``SESSION`` marker, a lost interval, the end of the scan, a restore that moves the scan pointer back, and ``C`` or the scan pointer moving to a new ``expected`` while no gap is open and no scan runs. A jump sets the moved bit for one cycle. In that cycle the offsets still refer to the old value, so a ``FILL`` message, a ``GAP_SET`` marker of a lost interval, a snapshot record and a scan candidate wait one cycle. Other candidates are decided as usual. The restore bound is also raised by every row write, to the written row's ``n - 8191`` (or to ``n`` for the first row after reset). A snapshot record writes no row, so while it waits in the input register the bound does not change, and when it is loaded the bound changes only by the decision of the item before it. The read-ahead stage therefore compares ``N + 1`` with the present bound and with both values that a row write of that item can set, and the registered kind of row write chooses.

``T`` is raised only by a stored fill row and by a restore, and is set by ``SESSION``. The end of the scan is not decided in the cycle after ``T`` was raised or after a jump, because ``t_off`` and ``lag`` still refer to the old values, nor in the cycle after a ``GAP_SET`` marker.

The mirror registers themselves are still updated in full width (``C + 1``, the scan pointer plus one, the raises of ``T`` and of the restore bound). Each of these is computed from registers in parallel with the decision, and the decision only selects the result.

Markers
-------

``FRAME_END`` updates the mirror of ``expected``. The ``VERDICT`` record is a ``MARK`` with the kept count in ``fvi_price`` and the good flag in bit 15 of ``fvi_size``. Its sequence is taken from the frame's own first message (class ``PROV``, flag ``FIRST``), which is registered when that item is decided, because the mirror stays zero until the first ``FRAME_END`` or ``SESSION`` marker and a cut-through frame can come first. A bad frame whose end status was known before its first message was read sends no message. Its ``VERDICT`` takes the mirror of ``expected`` instead, which an earlier frame has set. For a good cut-through frame every provisional symbol flips ``ver`` and the provisional bits clear in one cycle, and a ``VERDICT`` record goes out. For a bad one the provisional bits clear, a ``VERDICT`` record goes out, the touched list is read back to issue one ``READ`` of the committed bank per symbol (kind ``CORRECTION``), and the undo log is unwound in reverse order to restore the chain tails. Input is held until both are done. The undo log holds one entry per append. An entry restores the tail and leaves the chain empty when the chain was empty before the frame, when a bulk change has dropped it since, or when its head now lies in the rejected frame because the scan popped every older row. A walk that has chased into a row of the rejected frame drops it and continues from its last row read once the undo log has been unwound.

``GAP_SET`` updates the gap mirror. When the last open gap closes, every speculative symbol flips ``ver``, becomes clean and drops its chain in one cycle, and a ``COMMIT`` record goes out. A lost gap sends a ``LOST`` record (sequence the first lost number, value the count) and makes every symbol stale in one cycle. When the lost interval starts at or below ``C``, ``C`` moves to its end. A gap that the arbiter declares lost as it leaves B-wait is never seen real here, and it lies above every row still to be applied. Its marker waits at the decision stage while a walk is pending, the scan pointer is behind ``C`` or the scan runs with no gap open, so that the rows below it are committed in sequence order, as the flip at a real gap would commit them, before every symbol becomes stale. Its end lies above the mirror of ``expected``, so the mirror then moves to that end in the same cycle as ``C`` and the scan pointer. Every walk context is freed and the replay candidates are dropped. ``SESSION`` sends a ``SESSION`` record and makes every symbol stale.

``spc_taken`` tells the arbiter which of its markers have shown on the window base. Bit 0 is raised two cycles after a ``FRAME_END`` is taken, when ``C`` and the scan pointer show that frame. Bit 1 is raised once for every lost report taken, when ``C`` no longer jumps because of it: at once while a gap is still open or the scan has rows left to read, and otherwise when the scan that the report started has ended and no walk is pending. Up to seven lost reports can wait for this (``lost_pend_q``).
``cfg_init_stale`` is sampled in the cycle the first item after reset is loaded into the input register, and when it is set every symbol becomes stale in that cycle, with no record. The state read of that item is made in the same cycle through the next-state function, so the item is already decided against the stale state. Software writes ``INIT_STALE`` together with ``ENABLE`` after the reset sweep, so the bit is not sampled at the end of the sweep.

Scan
----

The scan reads one row per cycle from the scan pointer while the pointer is below the scan limit, which is the start of the oldest open gap, or the scan end ``T`` after the last gap has closed. ``T`` is raised to one past every fill row that is stored rather than applied, and to ``expected`` at every restore. A lost interval sets it to ``C``, because every symbol is then stale and no stored row is read again, so the scan that the loss starts ends at once. The scan pointer is passed to ``sfh_spc_replay`` as its ``commit`` input, and the read pointer there runs ahead of it by the rows in the candidate queue.

While the scan pointer equals ``C``, a scan row of a speculative, poisoned or restoring symbol is issued as an ``APPLY`` on the committed bank (kind ``COMMITTED``, hedge class 3), the chain head is popped when the row is linked, and both pointers advance. A scan row below ``C`` is issued only for a restoring symbol, and only the scan pointer advances. Other rows are skipped without using a fair-value slot. A scan candidate whose sequence number is no longer the scan pointer is dropped.

The scan ends once the last gap has closed, the scan pointer has reached both ``C`` and ``T``, no scan read is in flight and no cut-through frame is active. At the end every poisoned or restoring symbol with a chain becomes lagging, every one without a chain becomes clean, and ``C`` and the scan pointer move to ``expected``.

Restores
--------

A snapshot record is decided like any input item. The restore bound is one register holding the lowest ``N + 1`` that can be restored. It is raised to the end of every lost interval (to ``expected`` when the marker's count is saturated and ``expected`` is higher), set to the new ``expected`` by ``SESSION``, set to the first message's sequence number after reset, and raised to ``n - 8191`` by every row write of sequence ``n``, which is computed when the item is registered. A record whose ``N + 1`` is below the bound, or whose symbol is not stale, is only counted.

A restore issues one ``SNAP`` item with the record's bid, ask and tick on the committed bank, so ``sfh_fv`` sets the book, reseeds ``fv`` and sets the applied point to ``N``. In the same decision the symbol becomes restoring, ``T`` is raised to ``expected`` and the scan is marked running. When ``N + 1`` is below the scan pointer, the pointer moves back to ``N + 1`` and ``flush`` is raised for one cycle. The flush empties the read stage, the candidate queue and the candidate register and resynchronizes the read pointer to the scan pointer. Walk contexts are not freed by it, and the walking bits stay set. Every context rewinds instead: its entries in flight are gone, a running context continues after its last decided row (its last row read becomes that row, so it relinks or sends its finish step), a running context that has decided no row reads its head again and counts the head's sequence number again, and a context waiting for its start step sends it again. A context keeps what it built, its closing order and its hold. A context that was not caught up when it rewound is not caught up again before its relink, because its last decided row can lie far behind.

No chain links a restoring symbol's rows below ``C``, because rows logged while a symbol is stale are written unlinked and the rows linked after its restore lie at or above ``C``. The rescan therefore never pops a chain head. ``LOST`` and ``SESSION`` set the scan pointer to the new ``C``.

``spc_walk_low`` is also kept at or below the scan pointer, so the arbiter drops a frame that would overwrite a row the rescan has not read yet.

Walks
-----

Lagging symbols are picked for a free walk context by a pipelined priority pick over their state bits. There are four walk contexts. A new context first sends a start step through the candidate queue. At the decision stage the start step checks that the symbol is still lagging with a chain and loads the head and tail slots into the context. The sequence number of the head is counted back from ``expected`` by its slot difference over the next two cycles.

Each context then chases its chain through the second copy of the link store at one row per cycle. Reading the row of slot ``s`` reads the replay buffer bank and the link of ``s`` in the same cycle. In the next cycle the link store output is the next slot ``n``, and it addresses the replay buffer bank and the link store directly, so the row of ``n`` and its link are read one cycle after those of ``s``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Walk context
     - Candidate path
   * - 0
     - row and link of ``s`` read, ``s`` becomes the last row read
     - entry for ``s`` enters the read stage
   * - 1
     - link of ``s`` returns and is the address of the row and link of ``n``
     - row of ``s`` in the read stage, moved to the candidate register or queue, entry for ``n`` enters the read stage
   * - 2
     - link of ``n`` returns and addresses the next row
     - row of ``s`` decided at the decision stage when no live item takes the slot

The link store output is used as an address in the cycle it returns only when all of the following hold. Otherwise it is kept in the context's next-slot register and read from there in a later cycle.

* ``s`` was not the chain tail when it was read. This is compared with the context's tail copy in cycle 0 and registered.
* ``n`` lies below the mirror of ``expected``. Because ``s`` lies below it and no row is more than 8,192 numbers behind it, this holds exactly when ``n`` lies in the circular slot range from ``s`` (excluded) to the low 13 bits of the mirror (excluded), or that range is the whole ring. Two 13-bit compares of ``n`` against flops decide it.
* The context wins the read stage, and the bank of ``n`` is not written by the live row of that cycle.

The path from the link store to the next read address is thus the fakeregfile clock-to-output time (218 ps in the ASAP7 library), the wrapper's row and lane multiplexers, a 2:1 multiplexer with the next-slot register, the read-stage multiplexers and the banks' write-or-read address multiplexers, and the address pins of the link store and of both replay banks (48 macros, 50 ps setup). Both banks are reached because bit 0 of the same output chooses the bank. Every other select on the path comes from flops, and no adder or 64-bit compare is on it. The sequence number of ``n`` is that of ``s`` with the low 13 bits replaced by ``n`` and the upper bits incremented when ``n`` is not above ``s``. The link store keeps that bit beside each link, computed from the slot and the link when the link is written, so the upper bits are chosen by a bit of the same output rather than by a compare, with the increment taken from flops. The sequence number feeds only registers.

The read stage chooses its context from flops alone. The scan request depends on the live row write and on a flush, both decided in the same cycle from ``out_accept``, so it only gates the other contexts after the choice. The read enables and read addresses of the link store and of both banks are formed from the chosen context and from a scan readiness that also comes from flops. A read that the scan, a flush, a rollback, the range compares or the bank-conflict bit then stop is made anyway. The read stage's valid bit takes all of them, so such a read never becomes a candidate. ``out_accept`` therefore reaches a bank's chip enable only through the live row write at the last gate. A bank or the link store can be read in a cycle that issues nothing, which costs power but no slot.

The range compares and the bank-conflict bit of a returned link form one term, because only the context that made the link read can use it. Each context loads its last row read and its sequence number from its own next-slot register or from the link store output through one 2:1 multiplexer, enabled by that term and by the choice from flops.

Rows reach the decision stage in chain order. The first row reads the committed bank and writes the other bank, later rows read and write the other bank (kind ``REPLAY``, hedge class 3).

Each context keeps its own copy of the tail, written from every chain-pointer write of its symbol (appends and undo entries). The copy is current one cycle after the write, which is also the first cycle in which the link store returns the link written with it. When a row has been appended after the tail row was read, the context reads the link of its last row again (a relink), and the chase continues from the returned slot. A relink takes the link port ahead of every row read, so it is made in the cycle after the append unless another relink or the undo log is being served.

In the cycle after a context has read its tail row, it sends a finish step that carries the slot of that row. At the decision stage the finish step flips only if the chain tail still equals the slot it carries. An unchanged tail means that nothing was appended after the tail row was read, so no row can have been read after it either. The flip changes ``ver``, the symbol becomes clean, and a ``READ`` of the new committed bank goes out with kind ``SYM_COMMIT`` and hedge class 1. A finish step that finds another tail does nothing, because the append has already started a relink, and the context sends a new finish step when it reaches the new tail.

A symbol with a message in most frames would rarely let a finish step find its tail unchanged, so a walk that has caught up is closed by a hold. A running context whose head is known is caught up unless it holds a next slot below the mirror of ``expected``, a link returns in that cycle with a slot below the mirror (the range compare above), or it has a relink pending from before the previous ``FRAME_END``. When a ``FRAME_END`` other than a bad verdict is decided, every caught-up context becomes closing. From the next cycle, a live message of a closing symbol is held at the decision stage until that walk has ended, so no row can be appended to a closing chain, and every row left on it lies below the new mirror. Other live items keep their priority, except that while any context is closing, a live item waits one cycle after another live item whenever a replay candidate is ready, so replay candidates get at least every other slot. Closing contexts read ahead of the scan and the other contexts, in the order in which they became closing, and no other read is made in a cycle in which a closing context has a row or finish step to read. The closing context reads its remaining rows, its finish step finds the tail unchanged, and it flips. A context stops closing when its walk ends for any reason.

The finish takes a bounded number of cycles. Let the ``FRAME_END`` of frame ``F`` with ``n`` kept messages be decided in cycle 0, and count only cycles in which the decision stage may issue (``out_accept`` high and no slot left empty for a table write). At most four entries are ahead in the read stage, the queue and the candidate register, because a read is made only while at most two wait. The closing contexts then have at most ``n`` rows (those of ``F``) and one finish step each to read. Another context or the scan can read only in a cycle in which no closing context has a request, which happens at most once after each relink. Replay candidates are decided in at least every other cycle, two cycles after their read, and a read blocked by a live row write is made up in the cycle after it. The last finish step of a context closed at ``F`` is therefore decided by cycle ``2n + 32``. The interface states ``2n + 40`` cycles from the ``VERDICT`` record to the ``SYM_COMMIT`` record. A walk that is not yet caught up at a ``FRAME_END`` does not close there.

A walk ends at its flip, at the gap rule below, or when its symbol is no longer lagging. Its context then drains: entries of that context still in the queue leave the candidate register without a decision, and the context is free when none is left. On a bad verdict every running context drops a next slot that came from a link read, and no context reads rows or links until the undo log has been unwound. The chase then resumes from the last row read, which lies below ``expected`` and therefore outside the rejected frame.

Walks keep running while a real gap is open. A walk row at or beyond the start of the oldest real gap is not applied. If the walk has built anything, the symbol flips there, so every row below the gap is committed, and a ``READ`` of the new committed bank goes out in the same decision with kind ``SYM_COMMIT``, hedge class 1 and the sequence number of the last row applied. Because it is issued in the flip's own decision, the record precedes every later record of the symbol, such as the ``COMMITTED`` record of a fill at ``C``. The flip is counted in ``WALKS`` like a finished walk. The symbol becomes poisoned with that row as its chain head, and the scan and a later walk apply the rest once the gap fills. A walk that has built nothing stops there without a flip or a record. A closing walk that meets the gap rule ends there as well.

``spc_walk_low`` is a lower bound. It is ``C`` at the end of the scan that made the oldest pending walks lagging, or the last row applied by a running walk when that is lower, and it is ``spc_commit`` when no walk is pending.

Only the end of a scan makes a symbol lagging, so no walk is pending from a lost interval or a ``SESSION`` marker until the next scan end (``walks_quiet_q``). This covers the registered lagging summary, which still shows the old states in the next cycle, and the picks of the two cycles after the marker, whose contexts find the symbol stale at their start step and read no row. ``spc_walks_pending`` is therefore clear from the cycle in which the mirror of ``expected`` takes the end of a lost interval.

Slot scheduler
--------------

A live item takes the fair-value slot when one is ready. While a walk is closing, a live message of its symbol waits, and a live item that follows another live item waits one cycle when a replay candidate is ready. Every other slot goes to the scan or a walk, except that one slot is left empty for each host table write request. The replay buffer banks are single-port, so a scan or walk read waits when the live row write of the same cycle uses its bank. Issue stops while ``out_accept`` is low.

Scan rows, walk rows, start steps and finish steps share one read stage and are read ahead into a queue of up to five candidates behind the candidate register. A new read is made only while at most two entries wait in the queue and the read stage. A relink takes the link port ahead of every row read. The read stage then serves closing contexts first, oldest closing first, then the scan, then the other contexts from context 0 to context 3. A scan candidate whose sequence number is no longer ``C`` when it is decided is dropped.

Build without speculation
-------------------------

With ``SFH_NO_SPEC`` defined the controller keeps the replay buffer, the scan, the touched list and the restores, and drops what exists only for speculation.

.. list-table::
   :header-rows: 1

   * - Part
     - In this build
   * - chain pointers (both copies), their forwarding and the sweep of them
     - removed
   * - chain valid and walking bits, the lagging pick ``sfh_spc_pick``
     - removed, ``l_cv``, ``r_cv`` and ``lag_vec`` are zero
   * - undo log of the cut-through frame
     - removed, the unwind ends after the corrections
   * - appends, chain pops, start, row and finish steps, flips at a new gap
     - removed from the decision stage
   * - ``sfh_spc_walk`` (walk contexts, chase and closing hold) and the link store copy in ``sfh_spc_replay``
     - removed, the read stage serves only the scan, and its walk and link outputs are zero
   * - source, context and slot fields of a candidate
     - removed, every candidate is a scan row and its slot is the low part of its sequence number
   * - scan end ``T``
     - ``expected`` while a poisoned or restoring symbol has rows logged for the scan (``rows_due_q``), and the scan pointer otherwise

The state table changes as follows. ``POST`` for a clean symbol writes the row and makes the symbol poisoned. ``PROV``, ``LIVE`` and ``POST`` for a poisoned or restoring symbol only write the row. The flip at the last gap finds no speculative symbol, but its ``COMMIT`` record still goes out. At the end of the scan every poisoned or restoring symbol becomes clean.

The scan may end only between frames, because rows that a poisoned symbol logged in a frame still in progress lie above the mirror of ``expected`` and would otherwise never be applied. ``frame_open_q`` is set by the first message item of a frame and cleared by its ``FRAME_END``. To bound the end under steady traffic, the next frame's first message is held in the input register while the scan is running with no gap open, no frame is open and the scan pointer is within ``SFH_SCAN_HOLD`` (16) of ``T``. The distance is registered, so it is one cycle old. In the cycle after ``T`` or the scan pointer jumps (``FRAME_END``, ``SESSION``, a lost gap, a restore, the setting of ``rows_due_q`` or the end of a scan) it is not trusted and the item is held for that cycle. While the item is held every slot goes to the scan, which reads one row per cycle, so the scan reaches ``T`` and ends within 24 decision cycles. The bound checker asserts this bound, counting only cycles in which the decision stage may issue.

``rows_due_q`` is set by every state write that makes a symbol poisoned or restoring, and cleared by a lost interval, ``SESSION`` and the end of the scan, after which no symbol is poisoned or restoring. While it is clear the scan has nothing to apply, so a scan started by a lost gap ends as soon as no frame is open, and ``C`` moves to ``expected``. Otherwise the scan pointer, which is the window base of this build, would stay at the end of the lost interval while the scan read rows of stale symbols up to ``expected``, and the frame that triggered the window limit would be dropped against it. The bound checker asserts that ``rows_due_q`` is set exactly while some symbol is poisoned or restoring.

``spc_walks_pending`` is ``scanning_q`` in this build, and ``spc_walk_low`` is the scan pointer.

The read-ahead stage is the same in this build, including the wait of one cycle after a correction burst, which the input copy of the state bits needs. Because ``T`` follows ``expected`` and ``rows_due_q``, the end of the scan waits one cycle after ``FRAME_END``, ``GAP_SET``, ``SESSION`` and the setting of ``rows_due_q`` instead of after a raise of ``T``.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``sfh_spc``
     - ports, instances, host-slot count, fair-value item register
   * - ``sfh_spc_ahead``
     - input register, chain pointer RAMs and their forwarding, registered offsets and compare bits
   * - ``sfh_spc_decide``
     - decision stage
   * - ``sfh_spc_mirror``
     - sequence mirror, ``C``, scan pointer, ``T``, restore bound, steps and the moved bit
   * - ``sfh_spc_state``
     - state flops, their next-state function and the two read-ahead copies
   * - ``sfh_spc_pick``
     - priority pick of lagging symbols
   * - ``sfh_spc_replay``
     - replay buffer, link store copy of the candidate, scan read pointer, read stage and candidate queue
   * - ``sfh_spc_walk``
     - walk contexts, their requests and closing order, the chase with its link store copy, and the walk hold
   * - ``sfh_spc_frame``
     - touched list and undo log

Limitations
-----------

A restore that moves the scan pointer back drops the entries in flight, so a walk reads up to four rows again and a closing walk needs a relink more. The walk rule for a new gap makes the symbol poisoned rather than speculative for the rest of its chain, which commits the same values later and sends ``COMMITTED`` records for those rows instead of ``SPECULATIVE`` ones.

While a walk closes, a live message of its symbol and every item behind it wait until the flip, once per walk. A frame whose first message is of that symbol can then exceed the latency target. The other live items lose at most every other slot during the closing.

A ``FILL`` message of a lagging symbol waits in the same way until the walk flips or stops at the oldest gap, whether or not the walk is closing, and a walk that trails the live stream of its symbol is not bound by 2n + 40 cycles. A fill of a gap in B-wait that waits behind either hold is suppressed past the lag plus 32 cycles when the wait outlasts the lag. A close that starts at the end of the frame before the loss ends within 2n + 40 cycles of that frame's ``VERDICT`` record, while the line B copy of the loss arrives at least the lag after the end of that frame, so a close can only delay the fill when the lag is shorter than the close. Letting items of other symbols pass the held message would need a second input register with its own read-ahead of state bits and chain pointers, which is not designed.

A walk that trails the live stream of its symbol replays that symbol's rows at the rate its live items leave free, and the replay rate measured from the first to the last ``REPLAY`` record includes this catch-up time.

A finish step that finds an appended row and a start step for a symbol that is no longer lagging each take a candidate slot without issuing an item.

A ``GAP_SET`` marker of a gap lost as it left B-wait waits for the walks and the scan below it, and every item behind it waits with it. A ``FILL`` message, a ``GAP_SET`` marker of a lost interval, a snapshot record or a scan candidate that reaches the decision stage in the cycle after a jump of the commit mirror waits one cycle. The end of a scan waits one cycle after a jump, a raise of ``T`` or a ``GAP_SET`` marker. The input item waits one cycle after an undo burst.
