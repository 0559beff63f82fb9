Formal proofs of the arbiter
============================

The arbiter ``sfh_arb`` is checked with SymbiYosys at small sizes. Each proof has its own harness in ``dv/formal``. Four of them instantiate ``sfh_arb`` through the shared environment ``sfh_arb_fml_env``, which constrains the inputs to legal ingress behaviour, and keep the abstract bookkeeping their properties need. The fifth (``sfh_arb_fml_sched``) proves the request scheduler ``sfh_arb_req`` on its own. Every property is written twice in its harness: as a clocked ``assert property`` of one expression for Yosys (under ``FORMAL``), and as a concurrent SVA property for Verilator. ``make -f dv/formal/formal.mk formal`` runs every proof and fails unless each one passes or is listed in ``dv/formal/known_issues.txt``.

Harness
-------

The environment reads internal events of ``sfh_arb`` by hierarchical reference (the frame decision, ``FRAME_END`` issue and its verdict, the gap table, gap reports and the request channel). Reset is asserted in the first cycle only. Frame data is not modelled.

.. list-table::
   :header-rows: 1

   * - Input
     - Narrowing
   * - ``hd_first``
     - 3 bits, and ``hd_first + hd_count`` at most 8
   * - ``hd_count``
     - 0 to 2 messages, count zero exactly when the message area is empty
   * - ``hd_bytes``
     - 0 to 32 bytes (one or two words)
   * - ``hd_session``
     - 2 bits, below the harness's session count (3 for ordering, 2 for the ledger proofs, 1 for progress)
   * - ``hd_snapshot``
     - recovery stream only
   * - ``hd_start``, ``rd_data``
     - zero
   * - ``cfg_bwait``
     - 0 to 3, constant
   * - ``cfg_req_timeout``
     - 1 to 7, constant
   * - ``cfg_retry_limit``
     - 0 to 3, constant
   * - ``spc_commit``, ``spc_walk_low``
     - zero
   * - ``sweep_done``
     - free, stays high once high

A head descriptor stays valid and unchanged until it is popped, ``hd_avail`` never falls and never exceeds the frame's words, and once ``hd_done`` is seen the end status and ``hd_avail`` are final. A good frame has every word written. The progress proof also assumes that ``m_gap_tready`` is high within 2 cycles of ``m_gap_tvalid`` and that ``frm_ready`` is high at least every 2 cycles. The other proofs leave both handshakes free.

Scheduler harness
-----------------

``sfh_arb_fml_sched`` drives ``sfh_arb_req`` from an abstract gap table of four entries (free, held, real). Any free entry can be allocated, any held entry made real, any real entry freed, and any real entry split into a free one, in any cycle and in any combination the gap table can produce. An entry that the scheduler gives up is freed in the same cycle, as ``sfh_arb_gaps`` does. ``cfg_req_timeout`` is 1 to 7 and ``cfg_retry_limit`` 0 to 3, both constant. The freeze input of an entry is high for at most 3 cycles in a row, and the upper part of a split continues the freeze run of its parent because it is still inside the fill frame that split it. For ``f_sched_due`` the sink accepts within 2 cycles of ``m_gap_tvalid`` (K = 1), and the other properties leave ``m_gap_tready`` free. Sequence numbers are not modelled, because the scheduler only copies them into the request.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Statement
   * - ``f_order_at_expected``
     - ``sfh_arb_fml_order``
     - The beyond interval of a dispatched frame of class ``PROV``, ``LIVE`` or ``POST`` starts at ``expected`` as it was before the dispatch, except for the frame that starts a session.
   * - ``f_order_rising``
     - ``sfh_arb_fml_order``
     - That first sequence number is above the one of the previous such frame. A frame voided by a bad verdict is taken back out of the chain, and a session frame restarts it.
   * - ``f_order_expected_forward``
     - ``sfh_arb_fml_order``
     - ``expected`` never falls, except in the cycle after a bad cut-through verdict or a session frame.
   * - ``f_lost_none``
     - ``sfh_arb_fml_lost``
     - Every sequence number of the current session from its first frame up to ``expected`` was forwarded in a kept interval exactly once, or lies in a gap entry that is not free, or in an interval reported lost in this session.
   * - ``f_dup_none``
     - ``sfh_arb_fml_dup``
     - No sequence number of the current session is forwarded in a kept interval twice. The intervals of a cut-through frame are withdrawn when its verdict is bad.
   * - ``f_dup_inside``
     - ``sfh_arb_fml_dup``
     - No kept interval of a frame lies below the first sequence number of its session.
   * - ``f_progress_gap``
     - ``sfh_arb_fml_progress``
     - A real entry is closed or declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles of the acceptance of its gap's first request. The upper part of a split keeps the age of its parent.
   * - ``f_progress_life``
     - ``sfh_arb_fml_progress``
     - The same with the arbiter's own limit, ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 17 cycles plus 8 cycles for a fill frame in flight. It lies inside the bound of ``f_progress_gap`` and is reached in fewer steps.
   * - ``f_progress_attempt``
     - ``sfh_arb_fml_progress``
     - A real entry is closed, declared lost or requested again within ``REQ_TIMEOUT`` + 1 + 8 + 5 x 2 + 4 cycles of its latest accepted request (timeout, a fill frame in flight, and the request wait of the specification with K = 1).
   * - ``f_sched_life``
     - ``sfh_arb_fml_sched``
     - A real entry whose gap has had a request accepted is freed within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 17 cycles of that acceptance plus the longest freeze, whatever the other entries, the splits and ``m_gap_tready`` do. The upper part of a split keeps the age of its parent.
   * - ``f_sched_fair``
     - ``sfh_arb_fml_sched``
     - While an entry has a request due, at most three requests of other entries are loaded into the request register.
   * - ``f_sched_due``
     - ``sfh_arb_fml_sched``
     - A due request is accepted within 5 x (K + 2) cycles of falling due (fewer than 14 cycles of waiting with K = 1), whatever the other entries do. The wait of the upper part of a split starts at the split.

The ledger (``sfh_arb_fml_ledger``) counts, per sequence number of a window of 8 starting at the session's first frame, how often it was forwarded in a kept interval. A frame is counted in the cycle after its decision, when its intervals are on ``frm_keep``. Snapshot intervals are not counted. Gap entries still open from the previous session when a session changes are left out of both the cover and the lost intervals.

Results
-------

Every proof uses the smtbmc engine with yices and one solver process. The scheduler harness is proved by k-induction with the invariants written next to its properties (``f_inv_*``), so ``f_sched_life``, ``f_sched_fair`` and ``f_sched_due`` hold at every depth for the sizes above. The other results are bounded. abc pdr was tried on the ordering proof and did not converge within 10 minutes. A frame of one word takes about 5 cycles from decision to decision, and the cover runs give the step at which each scenario is first reached.

.. list-table::
   :header-rows: 1

   * - Run
     - Depth
     - Result
     - Time
     - Scenarios reached (step)
   * - ``order`` bmc
     - 20
     - pass
     - 444 s
     - second in-order frame (11), bad verdict (12), frame after a bad verdict (16)
   * - ``lost`` bmc
     - 17
     - pass
     - 1,151 s
     - session change (10), fill frame (15), lost report (16)
   * - ``dup`` bmc
     - 18
     - pass
     - 401 s
     - frame after a bad verdict (16)
   * - ``progress`` bmc
     - 40
     - not finished, no failure through step 33
     - 1,500 s (guard)
     - retry accepted (17), retry that waited for the request register (18), gap declared lost after a retry (20)
   * - ``sched`` prove
     - 4 (induction)
     - pass
     - 20 s
     - 
   * - ``sched`` prove_timed
     - 4 (induction)
     - pass
     - 17 s
     - 
   * - ``sched`` cover
     - 12
     - pass
     - 15 s
     - four entries with a request due (6), a split while a timeout runs (6), retry accepted (9)

The times were measured by ``make -f dv/formal/formal.mk formal`` on a shared machine with every proof of a task running side by side, so they are several times the times of a quiet machine. ``lost``, ``dup`` and ``progress`` bmc ran out of the 540 s guard of ``formal.mk`` in that run, and their results come from the same ``sby`` tasks run again with a guard of 1,500 s. The ``progress`` bmc was still solving step 34 when that guard ended it, so ``make formal`` fails on it until it completes on a less loaded machine. The depth of 17 to 20 cycles covers three to four frame decisions, including a gap opened, filled or lost, or a cut-through frame voided and sent again. Scenarios longer than that, such as several gaps open at once with retries, are not covered by the ordering and ledger proofs. ``f_progress_gap`` is not proved: no gap can reach an age of 65 cycles within 40 steps, so the bounded run cannot fail it. The life limit behind it is proved by ``f_sched_life``.

A mutant check was run by hand on a copy of the scheduler harness: with the wait bound of ``f_sched_due`` lowered to 8 cycles, a 14-step bmc fails. Lowered by one cycle (to 13), the proof still passes, because in this harness a request left over from a freed entry has always been accepted before the entry can be made real again.

The retry of the upper part of a split is not bounded by ``REQ_TIMEOUT`` + 5 x (K + 2) cycles after the parent's last accepted request. The upper part takes over a pending retry of its parent and its own wait starts at the split, so the two waits can add up. ``f_progress_attempt`` includes the upper part with the parent's time and has no failure through step 33, which is too short for that case. The life limit still applies to the upper part.

Not covered
-----------

The window limit (``WINDOW`` and the ``spc_*`` limit) cannot be reached with sequence numbers below 8. Frames of more than two messages or two words, line FIFO addressing and frame data are not modelled. The ordering proof is the only one with three sessions, so retirement of more than one session is checked there only.
