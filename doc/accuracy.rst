Fair-value accuracy
===================

The accuracy runs compare the fixed-point fair value with a double-precision model over 10^6 updates per symbol. The requirement is that the committed fair value stays within 2^-8 price units of a double-precision model computing exact ``exp(-dt/tau)`` and an exact microprice. ``make accuracy`` builds ``dv/accuracy/sfh_accuracy.c`` and runs it twice, as ``accuracy`` with the venue's default timestamp steps and as ``accuracy_long_idle`` with long quiet spells (see `Stimulus`_).

The fixed-point side is the C reference model (``sfh_model_apply`` on one symbol state per tau), which is the arithmetic of the interface specification, section "Fair value". The RTL is not simulated in these runs. Their link to the RTL is described in `Relation to the RTL`_.

Double-precision model
----------------------

The double-precision model is written from the intent of the specification, not from the fixed-point formulas. It keeps its own book and fair value per symbol and follows the same observation rules:

* a ``BID`` or ``ASK`` message sets its side of the book, and the observation is the microprice ``(b*qa + a*qb)/(qa + qb)`` when both sizes are nonzero,
* a one-sided book gives no observation,
* a ``TRADE`` gives the observation ``x = price``,
* the first observation sets ``fv = x``, and every later one sets ``fv = alpha*fv + (1 - alpha)*x`` with ``alpha = exp(-dt/tau)`` from libm.

``dt`` is the 64-bit tick delta, as the interface defines it, and the double model uses it with no cut at 2^30. An update is a message that gives its symbol an observation. After every update the error ``|fv/2^16 - fv_double|`` is taken in price units.

Stimulus
--------

The messages come from the venue generator's line A stream through its API, and every frame is decoded by the model's frame decoder with the venue's own type table and locators. Each venue instance has four symbols, so every symbol is a hot symbol and gets about a quarter of the messages. An instance ends when each of its symbols has had 10^6 updates. Both runs use the same eight instances, and they differ only in ``long_idle``:

* ``accuracy`` keeps the venue's default idle steps of up to 2^22 ns, so ``dt`` stays below 2^30 and only ``E2`` entries 0 to 11 are indexed,
* ``accuracy_long_idle`` sets ``long_idle``, so the idle steps reach 2^33 ns, every ``E2`` entry is indexed and about 6% of the updates have a ``dt`` of 2^30 or more.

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
     - 0 in ``accuracy``, 1 in ``accuracy_long_idle`` (2% of the timestamp steps are idle steps of up to 2^33 ns)
   * - other knobs
     - venue defaults

The exp tables are the venue's own APB writes, ``Ej[n] = round(2^24 * exp(-n * 2^(10j) / tau))``. Every update is applied at two values of tau, each with its own fixed-point state and its own double-precision state:

* 50,000 ns, the venue's tau,
* 100,000,000 ns, chosen so that every entry of ``E2`` is nonzero (``E2[1023]`` is about 2^-15.5).

With the venue's tau every ``E2`` entry above index 0 rounds to zero, so the second tau is the one that exercises the top table.

Ranges covered
--------------

The figures below are from ``make accuracy``. Both runs draw the same messages, so only the tick deltas and the table entries differ.

.. list-table::
   :header-rows: 1

   * - Range
     - ``accuracy``
     - ``accuracy_long_idle``
   * - Symbols
     - 32, with mean prices below 20,000 (8 symbols), 20,000 to 50,000 (16) and above 50,000 (8)
     - as ``accuracy``
   * - Prices
     - 4,955 to 64,061
     - as ``accuracy``
   * - Spread at a book update
     - 2 or less (3,659,106 updates, 14,800 of them crossed) and 6 or more (3,664,619)
     - as ``accuracy``
   * - Sizes at a book update
     - a size of 10 or less (505,314 updates) and a size of 900 or more (4,870,418)
     - as ``accuracy``
   * - Trades
     - 6,612,026 updates
     - as ``accuracy``
   * - One-sided book updates
     - 1,594,877 messages with no observation
     - as ``accuracy``
   * - ``dt`` 0 to 3
     - 2,739,048 updates
     - 2,739,046 updates
   * - ``dt`` 4 to 2^10 - 1
     - 11,970,634 updates
     - 11,970,310 updates
   * - ``dt`` 2^10 to 2^20 - 1
     - 15,934,414 updates
     - 14,742,033 updates
   * - ``dt`` 2^20 to 2^30 - 1
     - 1,355,872 updates
     - 625,663 updates
   * - ``dt`` of 2^30 and beyond
     - none
     - 1,922,916 updates
   * - Table entries indexed
     - all 1,024 entries of ``E0`` and ``E1``, 12 of ``E2``
     - all 1,024 entries of ``E0``, ``E1`` and ``E2``

A run fails if an entry of ``E0`` or ``E1`` is never indexed, if there is no update at ``dt`` 0 to 3, if no symbol has a low or a high mean price, or if a spread or size class has no update. ``accuracy_long_idle`` also fails if an entry of ``E2`` is never indexed or if no update has a ``dt`` of 2^30 or more.

Results
-------

Each run has 32,000,000 updates, each checked at both values of tau. The limit is 2^-8 = 3.906e-3 price units.

.. list-table::
   :header-rows: 1

   * - Symbol class
     - Symbols
     - ``accuracy``, tau 50,000 ns
     - ``accuracy``, tau 100,000,000 ns
     - ``accuracy_long_idle``, tau 50,000 ns
     - ``accuracy_long_idle``, tau 100,000,000 ns
   * - Mean price below 20,000
     - 8
     - 6.18e-5
     - 4.19e-4
     - 6.18e-5
     - 2.46e-4
   * - Mean price 20,000 to 50,000
     - 16
     - 6.71e-5
     - 5.14e-4
     - 6.71e-5
     - 2.70e-4
   * - Mean price above 50,000
     - 8
     - 5.89e-5
     - 4.30e-4
     - 5.89e-5
     - 2.71e-4
   * - All
     - 32
     - 6.71e-5
     - 5.14e-4
     - 6.71e-5
     - 2.71e-4

The worst error is 5.14e-4 price units in ``accuracy`` and 2.71e-4 in ``accuracy_long_idle``, about 1/7 and 1/14 of the limit. The microprice alone is within 1.75e-5 price units of the exact value, and the decay factor within 1.3e-7 of ``exp(-dt/tau)`` for ``dt`` below 2^30.

At a ``dt`` of 2^30 or more the specification takes the decay factor as zero, so the fixed-point value departs from the exact one by ``exp(-2^30/tau)`` times the difference between the old fair value and the new observation. At tau 100,000,000 ns the factor is 2.17e-5, which keeps the departure within 2^-8 only while that difference is below 180 price units. Over the venue's price range of 4,955 to 64,061 the difference can reach 59,106 price units, and the departure stays within 2^-8 for every tau up to 6.49e7 ns. In ``accuracy_long_idle`` the venue's mid price moves only with its messages, never with the time between them, so the difference after a quiet spell is a few price units and the worst error at a ``dt`` of 2^30 or more is 2.70e-4 price units.

The program also prints the worst error per ``dt`` range and per book shape, and one line per symbol is kept in ``build/accuracy/NAME.log``.

Run time
--------

``make accuracy`` builds the program and runs the two runs one after the other, each on one thread in about 15 to 18 seconds on an idle machine. Each run prints its summary and a final line, ``PASS NAME: worst error E price units over N updates`` or ``FAIL NAME: reason, worst error E price units over N updates``. A missing result line, a crash or a run over 600 seconds is a failure. A run listed by name in ``dv/tests/known_failures.txt`` prints its failure without failing the target, and a listed run that passes fails the target so that its line is removed. No run is listed.

Relation to the RTL
-------------------

The 10^6-update runs use the C model, not the RTL. The RTL is compared with the same C model bit for bit in two places:

* The unit testbench (``make unit-fv``) checks every record of the fair-value pipeline. None of its runs (``random``, ``burst``, ``flip``, ``snap``, ``exp``, ``wide``) uses the venue's ranges. Prices are 20,000 to 20,039, ticks advance by 0 to 11 or make a quiet spell, a step back or a jump to a random 64-bit value, and only ``E0[0..15]``, ``E1[0..1]`` and ``E2[0..1]`` are loaded, with tau of 4 to 63 ns. The ``E1`` and ``E2`` operands of the decay products are therefore 2^24, zero or a few units.
* The top-level tests (``make test-top``) drive the whole block from the venue and compare the value of every final record. They load all 3,072 exp entries at the venue's tau of 50,000 ns, so their stimulus has the venue's prices, spreads, sizes and tick deltas at that tau, with general ``E1`` entries but every ``E2`` entry above index 0 at zero.

No RTL run uses the second tau, so no RTL run multiplies by a general ``E2`` entry. The equality of the RTL and the C model on that part of the stimulus has not been shown.

Limits
------

The runs bound the error and do not check the bit-exact result. A change of the fixed-point rounding that stays within 2^-8 passes here and is caught only by the bit-for-bit tests.

No message is replayed in these runs, so the completion of a replay row's tick from the newest whole tick is not exercised here. ``make unit-fv`` checks it against the C model.
