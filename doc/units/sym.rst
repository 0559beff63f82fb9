Locator lookup (sfh_sym)
========================

The locator lookup maps the locator of every message item to its symbol. Each lookup reads set ``h0(k)`` of bank 0 and set ``h1(k)`` of bank 1 in the same cycle and compares the locator with all 128 stash entries. Markers and items that are already ``NOOP`` pass without a lookup and are not counted again.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - bank 0, bank 1
     - 512 x 180 each
     - ``sfh_ram_sp``
   * - stash
     - 128 x (1 + 32 + 12)
     - flops, valid bits reset
   * - output queue
     - 4 items
     - ``sfh_fifo``

A set row holds four ways of 45 bits. Way ``w`` occupies row bits ``45w + 44`` to ``45w``.

.. list-table::
   :header-rows: 1

   * - Entry bits
     - Field
   * - 11:0
     - symbol
   * - 43:12
     - locator
   * - 44
     - valid

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - input
     - item taken, both hashes formed (XOR only), both banks read, stash compared and the stash symbol selected
   * - 1
     - ``_s1``
     - eight way compares, symbol chosen, item completed and pushed into the output queue
   * - 2
     - output
     - item at the head of the output queue

A hit fills the symbol field. A miss turns the action into ``NOOP``, sets flag ``UNKNOWN_LOC`` and pulses ``UNKNOWN_LOC`` of the item's line one cycle later. A miss of a ``PROV`` item is held until the ``FRAME_END`` marker of its cut-through frame, dropped after a bad verdict and paid out after a good one by the same ``sfh_cut_through_count`` as in the splitter (Message splitter (sfh_msx), Flow control). The stash symbol is selected in cycle 0, so a stash write in the following cycle cannot pair an old key match with a new symbol.

The stage after the banks never stalls. ``in_ready`` is high while the queue has a free place for every item in flight (queue count plus the item in ``_s1`` below 4), so an item that is taken always finds room, and one item per cycle flows when the output is ready. The latency is 2 cycles, within the budget of 3.

If a locator hits in more than one place, bank 0 wins over bank 1 and the lower way wins, then the stash. The table must never hold a locator in two valid places with different symbols. During a move the locator is briefly valid in its old and new places with the same symbol, which gives the same result. A violation is a software error, and the checker reports it (``a_places_agree``, ``a_ways_single``, ``a_stash_single``).

Host writes
-----------

A write holds ``loc_wr_valid`` until ``loc_wr_done`` pulses. ``loc_wr_index`` bit 23 selects the stash.

.. list-table::
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - idle
     - a stash write is done in this cycle
     - ``loc_wr_valid`` and no sweep
   * - read
     - reads the set row of the addressed bank
     - a cycle without a lookup
   * - merge
     - registers the row with the addressed way replaced
     - next cycle
   * - write
     - writes the merged row
     - a cycle without a lookup
   * - done
     - pulses ``loc_wr_done``
     - next cycle

A cycle without a lookup is any cycle in which no message needing a lookup is taken, so markers, ``NOOP`` items and idle input all leave room. With idle input a RAM write pulses ``loc_wr_done`` 4 cycles after ``loc_wr_valid`` is first seen. Under traffic it needs one free cycle for the read and, after the merge, one for the write.

Only the host writes the rows after the sweep, so the row cannot change between the read and the write, and a lookup in that interval reads the complete old row. A lookup taken before the write cycle sees the old entry, and every lookup from the cycle of ``loc_wr_done`` on sees the new one. A stash write and a lookup in the same cycle give the old entry.

Reset and sweep
---------------

While ``sweep_active`` is high both banks write zero rows at ``sweep_addr[8:0]``, ``in_ready`` is low and host writes wait. The sweep covers each row 8 times. Reset clears the stash valid bits, the host write state, the ``_s1`` valid bit and the queue pointers.

Checker
-------

``sfh_sym_chk`` asserts the handshakes, that no lookup shares a cycle with a host read or write of the banks, that no host access runs during the sweep, that ``loc_wr_done`` is a single-cycle pulse while ``loc_wr_valid`` is high, the queue push and pop rules, and the placement rule above.
