Formal proofs of the arbiter
============================

The arbiter ``sfh_arb`` is checked with SymbiYosys at small sizes. Each proof has its own harness in ``dv/formal``. Four of them instantiate ``sfh_arb`` through the shared environment ``sfh_arb_fml_env``, which constrains the inputs to legal ingress behaviour, and keep the abstract bookkeeping their properties need. The fifth (``sfh_arb_fml_sched``) proves the request scheduler ``sfh_arb_req`` on its own. Every property is written twice in its harness: as a clocked ``assert property`` of one expression for Yosys (under ``FORMAL``), and as a concurrent SVA property for Verilator.

``make formal`` runs every task of every proof, at most three at a time (``FORMAL_JOBS``), and fails unless each one passes or is listed in ``dv/formal/known_issues.txt``. Each run has a wall-time guard, and a run stopped by its guard fails. The logs and traces are placed in ``build/formal``.

Harness
-------

The environment reads internal events of ``sfh_arb`` by hierarchical reference: the frame decision (``d_dispatch``, ``d_session``), ``session_change``, the ``FRAME_END`` issue and its verdict (``issue_end``, ``end_good``, ``ctx_cut``), the gap table (``gap_state``, ``gap_first``, ``gap_end``, ``gap_expire``), gap reports (``report_take``, ``report_id``, ``report_state``, ``report_first``, ``report_count``) and, inside ``u_gaps``, ``held_id``, ``split_any``, ``split_parent``, ``free_id``, and ``u_req.req_accept`` and ``u_req.offered_q``. The progress harness also reads ``is_held``, ``is_free``, ``split_src``, ``held_close`` and ``kill_all`` of ``u_gaps``, and the ports and ``started_q`` of ``u_gaps.u_req``. A change of these names in the RTL breaks the harness at elaboration. Reset is asserted in the first cycle only. Frame data is not modelled.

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
     - 2 bits, below the harness's session count (3 for ordering, 2 for the others)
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

A head descriptor stays valid and unchanged until it is popped, ``hd_avail`` never falls and never exceeds the frame's words, and once ``hd_done`` is seen the end status and ``hd_avail`` are final. A good frame has every word written. The progress proof also assumes that ``frm_ready`` is high at least every 2 cycles. ``m_gap_tready`` is free in every proof on ``sfh_arb``.

Scheduler harness
-----------------

``sfh_arb_fml_sched`` drives ``sfh_arb_req`` from an abstract gap table of four entries (free, held, real), the full ``SFH_NUM_GAPS``. Any free entry can be allocated, any held entry made real or freed, any real entry freed, and any real entry split into a free one, in any cycle and in any combination the contract below allows. An entry that the scheduler gives up is freed in the same cycle, as ``sfh_arb_gaps`` does. ``cfg_req_timeout`` is 1 to 7 and ``cfg_retry_limit`` 0 to 3, both constant. The freeze input of an entry is high for at most 8 cycles in a row, and the upper part of a split continues the freeze run of its parent because it is still inside the fill frame that split it. For ``f_sched_due`` the sink accepts within 2 cycles of ``m_gap_tvalid`` (K = 1), and the other properties leave ``m_gap_tready`` free. Sequence numbers are not modelled, because the scheduler only copies them into the request.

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
   * - ``f_progress_alloc``
     - ``sfh_arb_fml_progress``
     - A new gap takes one entry, and that entry is free with no report pending.
   * - ``f_progress_start``
     - ``sfh_arb_fml_progress``
     - Only held entries are made real when b-wait ends.
   * - ``f_progress_stop``
     - ``sfh_arb_fml_progress``
     - Only real entries are stopped, and an entry the scheduler gives up is stopped in the same cycle.
   * - ``f_progress_split``
     - ``sfh_arb_fml_progress``
     - A fill splits at most one entry, the split entry is real and not stopped in that cycle, and the upper part goes to a free entry that no new gap takes in the same cycle.
   * - ``f_progress_freeze``
     - ``sfh_arb_fml_progress``
     - The freeze input of an entry is high for at most 8 cycles in a row, counting the run of the parent for the upper part of a split.
   * - ``f_sched_life``
     - ``sfh_arb_fml_sched``
     - A real entry whose gap has had a request accepted is freed within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 17 + 8 cycles of that acceptance, whatever the other entries, the splits and ``m_gap_tready`` do. The upper part of a split keeps the age of its parent.
   * - ``f_sched_fair``
     - ``sfh_arb_fml_sched``
     - While an entry has a request due, at most three requests of other entries are loaded into the request register.
   * - ``f_sched_due``
     - ``sfh_arb_fml_sched``
     - A due request is accepted within 5 x (K + 2) cycles of falling due (fewer than 14 cycles of waiting with K = 1), whatever the other entries do. The wait of the upper part of a split starts at the split.

The ledger (``sfh_arb_fml_ledger``) counts, per sequence number of a window of 8 starting at the session's first frame, how often it was forwarded in a kept interval. A frame is counted in the cycle after its decision, when its intervals are on ``frm_keep``. Snapshot intervals are not counted. Gap entries still open from the previous session when a session changes are left out of both the cover and the lost intervals.

Progress
--------

Progress is proved in two parts that meet at the ports of ``sfh_arb_req``. The five ``f_progress_*`` properties are the contract: together they say that the gap table of ``sfh_arb`` drives the scheduler only in ways the scheduler harness allows. The scheduler harness then proves ``f_sched_life``, ``f_sched_fair`` and ``f_sched_due`` for every scheduler input that keeps to the contract, by k-induction, so these hold at every depth for timeouts of 1 to 7 and 0 to 3 retries.

A gap is therefore closed or declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 25 cycles of the acceptance of its first request. This lies inside the bound of the interface specification, ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles, and a freeze run of up to 47 cycles would still meet it. The scheduler has no sequence numbers and its four entries are the design's full table, so its proof carries over to the full-size design unchanged. The contract, in contrast, is bounded: it is proved on the whole arbiter at 3-bit sequence numbers and two sessions for the first 24 cycles after reset.

The contract properties are relations between the gap table and the scheduler inputs in one cycle, and the harness turns the freeze run into one with a counter. A bounded run therefore checks them in every cycle up to its depth, and a break shows as soon as its state is reachable, with no timeout to run out first. The cover run shows that the gap-table events the contract speaks of are reached inside the 24 cycles: a held entry freed (step 13), a give-up (15), a split of a running gap (16) and a retry (17). The longest freeze run reached is 5 cycles (step 22), so the limit of 8 holds with a margin of 3 within the depth. Gap-table states that take more than 24 cycles to reach, such as four entries open at once with a split, or back-to-back fill frames of one gap, are not covered by the contract.

An end-to-end bounded check of the life bound on the whole arbiter does not decide at these sizes. With a timeout of 1 and no retry the bound ends 26 cycles after the first accepted request, so such a run needs a depth of about 40, and a run to depth 40 was still solving step 34 after 1,500 s. It is not run.

Results
-------

The bounded proofs of ordering, nothing lost and nothing duplicated use the smtbmc engine with yices. The contract uses the ``abc bmc3`` engine, and its cover run uses smtbmc with yices. For abc the script maps memories and cells itself and turns every undriven or ``x`` bit into a free input, which can only add behaviour. The scheduler harness is proved by k-induction with the invariants written next to its properties (``f_inv_*``). abc pdr did not converge on the ordering proof within 10 minutes, nor on the contract, where it was stopped after 8 minutes at frame 10. abc bmc3 was slower than yices on the ``lost`` proof. A frame of one word takes about 5 cycles from decision to decision, and the cover runs give the step at which each scenario is first reached.

.. list-table::
   :header-rows: 1

   * - Run
     - Depth
     - Result
     - Time
     - Guard
     - Scenarios reached (step)
   * - ``order`` bmc
     - 20
     - pass
     - 205 s
     - 1,200 s
     - 
   * - ``order`` cover
     - 20
     - pass
     - 39 s
     - 600 s
     - second in-order frame (11), bad verdict (12), frame after a bad verdict (16)
   * - ``lost`` bmc
     - 17
     - pass
     - 858 s
     - 2,400 s
     - 
   * - ``lost`` cover
     - 17
     - pass
     - 51 s
     - 600 s
     - session change (10), fill frame (15), lost report (16)
   * - ``dup`` bmc
     - 18
     - pass
     - 681 s
     - 1,800 s
     - 
   * - ``dup`` cover
     - 18
     - pass
     - 32 s
     - 600 s
     - frame after a bad verdict (16)
   * - ``progress`` bmc
     - 24
     - pass
     - 98 s
     - 600 s
     - 
   * - ``progress`` cover
     - 24
     - pass
     - 116 s
     - 600 s
     - held entry freed (13), give-up (15), split of a running gap (16), retry accepted (17), freeze run of 5 cycles (22)
   * - ``sched`` prove
     - 4 (induction)
     - pass
     - 89 s
     - 600 s
     - 
   * - ``sched`` prove_timed
     - 4 (induction)
     - pass
     - 75 s
     - 600 s
     - 
   * - ``sched`` cover
     - 12
     - pass
     - 5 s
     - 600 s
     - four entries with a request due (6), a split while a timeout runs (6), retry accepted (9)

The times were measured by ``make formal`` on a shared machine of 8 cores at a load average of 36, with three runs side by side, so they are several times the times of a quiet machine. The whole run took 860 s of wall time, and an earlier run at the same load took 1,003 s. The ``lost`` bmc is started first and ends last, and every other run fits beside it in the two remaining places. Each guard is at least twice the measured time.

The depth of 17 to 20 cycles covers three to four frame decisions, including a gap opened, filled or lost, or a cut-through frame voided and sent again. Scenarios longer than that, such as several gaps open at once with retries, are not covered by the ordering and ledger proofs. The earliest lost report is at step 16, and the ledger credits a reported interval from the next cycle, so at depth 17 ``f_lost_none`` does not yet check a number that is accounted for by a lost report only. Such a number lies in a gap entry that is not free up to that cycle.

A mutant check was run by hand on a copy of the scheduler harness: with the wait bound of ``f_sched_due`` lowered to 8 cycles, a 14-step bmc fails. Lowered by one cycle (to 13), the proof still passes, because in this harness a request left over from a freed entry has always been accepted before the entry can be made real again. With the freeze limit of the contract set to 3 cycles, the ``progress`` bmc fails at step 17: a fill frame holds the freeze of its gap from its dispatch to its ``FRAME_END``, 4 cycles.

The retry of the upper part of a split is not bounded by ``REQ_TIMEOUT`` + 5 x (K + 2) cycles after the parent's last accepted request. The upper part takes over a pending retry of its parent and its own wait starts at the split, so the two waits can add up. The life limit still applies to the upper part.

Not covered
-----------

The window limit (``WINDOW`` and the ``spc_*`` limit) cannot be reached with sequence numbers below 8. Frames of more than two messages or two words, line FIFO addressing and frame data are not modelled. The ordering proof is the only one with three sessions, so retirement of more than one session is checked there only.
