Fair-value accuracy
===================

The accuracy run compares the fixed-point fair value with a double-precision model over 10^6 updates per symbol. The requirement is that the committed fair value stays within 2^-8 price units of a double-precision model computing exact ``exp(-dt/tau)`` and an exact microprice. The run is ``make accuracy``, and the program is ``dv/accuracy/sfh_accuracy.c``.

The fixed-point side is the C reference model (``sfh_model_apply`` on one symbol state per tau), which is the arithmetic of the interface specification, section "Fair value". The RTL is not simulated in this run. Its link to the RTL is described in `Relation to the RTL`_.

Double-precision model
----------------------

The double-precision model is written from the intent of the specification, not from the fixed-point formulas. It keeps its own book and fair value per symbol and follows the same observation rules:

* a ``BID`` or ``ASK`` message sets its side of the book, and the observation is the microprice ``(b*qa + a*qb)/(qa + qb)`` when both sizes are nonzero,
* a one-sided book gives no observation,
* a ``TRADE`` gives the observation ``x = price``,
* the first observation sets ``fv = x``, and every later one sets ``fv = alpha*fv + (1 - alpha)*x`` with ``alpha = exp(-dt/tau)`` from libm.

``dt`` is the tick delta modulo 2^32, as the interface defines it, and the double model uses it with no cut at 2^30. An update is a message that gives its symbol an observation. After every update the error ``|fv/2^16 - fv_double|`` is taken in price units.

Stimulus
--------

The messages come from the venue generator's line A stream through its API, and every frame is decoded by the model's frame decoder with the venue's own type table and locators. Each run is one venue instance of four symbols, so every symbol is a hot symbol and gets about a quarter of the messages. A run ends when each of its symbols has had 10^6 updates.

.. list-table::
   :header-rows: 1

   * - Knob
     - Value
   * - ``symbols``
     - 4
   * - ``seed``
     - 1 to 8 (runs ``venue_a`` to ``venue_h``)
   * - ``line_b_enable``, ``loss_a_ppm``, ``idle_ppm``
     - 0
   * - ``max_msgs``
     - 32
   * - ``long_idle``
     - 1, so 2% of the timestamp steps are idle steps of up to 2^33 ns
   * - other knobs
     - venue defaults

The exp tables are the venue's own APB writes, ``Ej[n] = round(2^24 * exp(-n * 2^(10j) / tau))``. Every update is applied at two values of tau, each with its own fixed-point state and its own double-precision state:

* 50,000 ns, the venue's tau,
* 100,000,000 ns, chosen so that every entry of ``E2`` is nonzero (``E2[1023]`` is about 2^-15.5).

With the venue's tau every ``E2`` entry above index 0 rounds to zero, so the second tau is the one that exercises the top table.

Ranges covered
--------------

The figures below are from ``make accuracy``.

.. list-table::
   :header-rows: 1

   * - Range
     - Covered
   * - Symbols
     - 32, with mean prices below 20,000 (8 symbols), 20,000 to 50,000 (16) and above 50,000 (8)
   * - Prices
     - 4,955 to 64,061
   * - Spread at a book update
     - 2 or less (3,659,106 updates, 14,800 of them crossed) and 6 or more (3,664,619)
   * - Sizes at a book update
     - a size of 10 or less (505,314 updates) and a size of 900 or more (4,870,418)
   * - Trades
     - 6,612,026 updates
   * - One-sided book updates
     - 1,594,877 messages with no observation
   * - ``dt`` 0 to 3
     - 2,739,046 updates
   * - ``dt`` 4 to 2^10 - 1
     - 11,970,310 updates
   * - ``dt`` 2^10 to 2^20 - 1
     - 14,742,276 updates
   * - ``dt`` 2^20 to 2^30 - 1
     - 832,819 updates
   * - ``dt`` of 2^30 and beyond
     - 1,715,517 updates
   * - Table entries indexed
     - all 1,024 entries of ``E0``, ``E1`` and ``E2``

The run fails if any exp table entry is never indexed, if there is no update at ``dt`` 0 to 3 or at ``dt`` of 2^30 and beyond, if no symbol has a low or a high mean price, or if a spread or size class has no update.

Results
-------

The run has 32,000,000 updates, each checked at both values of tau. The limit is 2^-8 = 3.906e-3 price units.

.. list-table::
   :header-rows: 1

   * - Symbol class
     - Symbols
     - Worst error at tau 50,000 ns
     - Worst error at tau 100,000,000 ns
   * - Mean price below 20,000
     - 8
     - 6.18e-5
     - 2.46e-4
   * - Mean price 20,000 to 50,000
     - 16
     - 6.71e-5
     - 2.70e-4
   * - Mean price above 50,000
     - 8
     - 5.89e-5
     - 2.71e-4
   * - All
     - 32
     - 6.71e-5
     - 2.71e-4

The worst error over every update and symbol is 2.71e-4 price units, about 1/14 of the limit. The microprice alone is within 1.75e-5 price units of the exact value, and the decay factor within 1.2e-7 of ``exp(-dt/tau)`` for ``dt`` below 2^30. At ``dt`` of 2^30 and beyond the specification takes the decay factor as zero, which differs from the exact value by at most 2.2e-5 at the second tau.

The program also prints the worst error per ``dt`` range and per book shape, and one line per symbol is kept in ``build/accuracy/accuracy.log``.

Run time
--------

``make accuracy`` builds the program and runs it on one thread in about 15 to 18 seconds. It prints the summary and a final line, ``PASS accuracy: worst error E price units over N updates`` or ``FAIL accuracy: reason``, and exits non-zero on failure. A missing result line, a crash or a run over 600 seconds is a failure.

Relation to the RTL
-------------------

The 10^6-update run uses the C model, not the RTL. The RTL is compared with the same C model bit for bit in two places:

* The unit testbench (``make unit-fv``) checks every record of the fair-value pipeline. None of its runs (``random``, ``burst``, ``flip``, ``snap``, ``exp``, ``wide``) uses the venue's ranges. Prices are 20,000 to 20,039, ticks advance by 0 to 11 or jump to a random 32-bit value, and only ``E0[0..15]``, ``E1[0..1]`` and ``E2[0..1]`` are loaded, with tau of 4 to 63 ns. The ``E1`` and ``E2`` operands of the decay products are therefore 2^24, zero or a few units.
* The top-level tests (``make test-top``) drive the whole block from the venue and compare the value of every final record. They load all 3,072 exp entries at the venue's tau of 50,000 ns, so their stimulus has the venue's prices, spreads, sizes and tick deltas at that tau, with general ``E1`` entries but every ``E2`` entry above index 0 at zero.

No RTL run uses the second tau, so no RTL run multiplies by a general ``E2`` entry. The equality of the RTL and the C model on that part of the stimulus has not been shown.

Limits
------

The run bounds the error and does not check the bit-exact result. A change of the fixed-point rounding that stays within 2^-8 passes here and is caught only by the bit-for-bit tests.

Both models take the same 64-bit tick delta, so the run does not measure the effect of quiet spells of 2^32 ticks or more, which depends on ``TS_SHIFT`` and tau rather than on the arithmetic.
