Formal proofs of the arbiter
============================

The arbiter ``sfh_arb`` is checked with SymbiYosys at small sizes. Each proof has its own harness in ``dv/formal``. Four of them instantiate ``sfh_arb`` through the shared environment ``sfh_arb_fml_env``, which constrains the inputs to legal ingress behaviour, and keep the abstract bookkeeping their properties need. The fifth (``sfh_arb_fml_sched``) proves the request scheduler ``sfh_arb_req`` on its own. Every property is written twice in its harness: as a clocked ``assert property`` of one expression for Yosys (under ``FORMAL``), and as a concurrent SVA property for Verilator.

``make formal`` runs every task of every proof, at most three at a time (``FORMAL_JOBS``), and fails unless each one passes or is listed in ``dv/formal/known_issues.txt``. Each run has a wall-time guard, and a run stopped by its guard fails, as does a run that ends without a result. The logs and traces are placed in ``build/formal``. The target is part of the test command of ``.ci/run``.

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
   * - ``spc_taken``
     - every ``FRAME_END`` and lost report, one cycle after its issue
   * - ``sweep_done``
     - free, stays high once high

A head descriptor stays valid and unchanged until it is popped, ``hd_avail`` never falls and never exceeds the frame's words, and once ``hd_done`` is seen the end status and ``hd_avail`` are final. A good frame has every word written. The progress proof also assumes that ``frm_ready`` is high at least every 2 cycles. ``m_gap_tready`` is free in every proof on ``sfh_arb``.

The design keeps its 64-bit sequence numbers. The ledger and the ``lost`` harness do their own arithmetic in 5 bits (``SEQ_W``, the sequence bits plus two). ``f_ledger_narrow`` and ``f_lost_narrow`` assert in every cycle that each number and keep bound they use is below 16, so the sum of two such numbers is below 32 and every 5-bit compare gives the same result as a 64-bit one. A design that produced a wider number would fail these assertions rather than pass. The ``order`` harness keeps 64 bits, because it has only a few compares.

The delivered map of ``sfh_arb_gaps`` is built with 16 rows in words of 8 bits under ``FORMAL`` (``SFH_MAP_ROWS`` and ``SFH_MAP_WORD_W`` in ``sfh_params.vh``), in place of 8,192 rows in words of 64 bits. The map is indexed by the sequence number modulo its row count. In the harness every sequence number the arbiter sees is at most 8, and a fill sets only rows below 8, so each number has its own row, row 8 and above are never set, and every search for a clear row stops at or before row 8. The small map therefore gives the same result as the full one for every input the harness allows.

Scheduler harness
-----------------

``sfh_arb_fml_sched`` drives ``sfh_arb_req`` from an abstract gap table of four entries (free, held, real), the full ``SFH_NUM_GAPS``. Any free entry can be allocated, any held entry made real or freed, any real entry freed, and any real entry split into a free one, in any cycle and in any combination the contract below allows. An entry that the scheduler gives up is freed in the same cycle, as ``sfh_arb_gaps`` does. ``cfg_req_timeout`` is 1 to 7 and ``cfg_retry_limit`` 0 to 3, both constant. The freeze input of an entry is high for at most 8 cycles in a row, and the upper part of a split continues the freeze run of its parent because it is still inside the fill frame that split it. For ``f_sched_due`` the sink accepts within 2 cycles of ``m_gap_tvalid`` (K = 1), and the other properties leave ``m_gap_tready`` free, which includes a sink that never accepts. Sequence numbers are not modelled, because the scheduler only copies them into the request.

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
   * - ``f_ledger_narrow``
     - ``sfh_arb_fml_lost``, ``sfh_arb_fml_dup``
     - In a cycle with a new frame or a bad verdict, the first sequence number on ``frm_first_seq`` and the bounds of every non-empty keep interval that is not a snapshot interval are below 16. So are the first number and the count of a lost report.
   * - ``f_lost_narrow``
     - ``sfh_arb_fml_lost``
     - ``expected`` and both bounds of every gap entry that is not free are below 16.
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
     - A real entry is freed within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 17 + 8 cycles of the end of its B-wait, or of the acceptance of its gap's first request once there is one, whatever the other entries, the splits and ``m_gap_tready`` do. The upper part of a split keeps the age of its parent.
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

A gap is therefore closed or declared lost within ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 25 cycles of the acceptance of its first request, or of the end of its B-wait while that request has not been accepted. This lies inside the bound of the interface specification, ``REQ_TIMEOUT`` x (``RETRY_LIMIT`` + 1) + 64 cycles, and a freeze run of up to 47 cycles would still meet it. The scheduler has no sequence numbers and its four entries are the design's full table, so its proof carries over to the full-size design unchanged. The contract, in contrast, is bounded: it is proved on the whole arbiter at 3-bit sequence numbers and two sessions for the first 24 cycles after reset.

The contract properties are relations between the gap table and the scheduler inputs in one cycle, and the harness turns the freeze run into one with a counter. A bounded run therefore checks them in every cycle up to its depth, and a break shows as soon as its state is reachable, with no timeout to run out first. The cover run shows that the gap-table events the contract speaks of are reached inside the 24 cycles: a held entry freed (step 13), a give-up (15), a split of a running gap (16) and a retry (17). The longest freeze run reached is 5 cycles (step 22), so the limit of 8 holds with a margin of 3 within the depth. Gap-table states that take more than 24 cycles to reach, such as four entries open at once with a split, or back-to-back fill frames of one gap, are not covered by the contract.

An end-to-end bounded check of the life bound on the whole arbiter does not decide at these sizes. With a timeout of 1 and no retry the bound ends 26 cycles after the first accepted request, so such a run needs a depth of about 40, and a run to depth 40 was still solving step 34 after 1,500 s. It is not run.

Sizes and depths
----------------

The proofs on ``sfh_arb`` run the full design, with its four gap entries and 64-bit sequence numbers. Only the inputs and the harness are narrowed. Each size below is small enough to keep the bounded runs short and large enough for the property it serves.

.. list-table::
   :header-rows: 1

   * - Size
     - Value
     - Why it is enough
   * - Sequence numbers
     - 3 bits, every frame ends at or below 8
     - The arbiter uses sequence numbers in compares, in differences from ``expected`` and in sums with message counts, so their order and distance matter and their size does not, as long as the window limit is not reached. Eight numbers hold a session frame, a frame beyond ``expected`` that opens a gap, the fill or loss of that gap and in-order frames after it. These are the scenarios the cover runs reach within the depths of the runs.
   * - Harness arithmetic
     - 5 bits
     - ``f_ledger_narrow`` and ``f_lost_narrow`` hold in every cycle, so no sum of two numbers wraps and the compares agree with 64-bit ones.
   * - Ledger window
     - 8 numbers from the first frame of the session
     - Every number of a session lies at or above its first number and below 8, so the window holds all of them.
   * - Messages and words per frame
     - 0 to 2 messages, 1 or 2 words
     - Two messages let a frame straddle ``expected`` or a gap bound, so that only part of it is kept. The word count only sets how long a frame holds the message path, because no property reads frame data.
   * - Sessions
     - 2, and 3 for ``order``
     - Two sessions give a session change with gap entries left over from the previous session. The third lets the ordering proof retire a session while another is current.
   * - Gap entries
     - 4 (``SFH_NUM_GAPS``)
     - The design's own table, not reduced.

The depth of each bounded run is set by the latest scenario its property must see, as shown by the step at which the cover run first reaches it. A frame of one word takes about 5 cycles from decision to decision, so 18 to 20 cycles hold three or four frame decisions.

.. list-table::
   :header-rows: 1

   * - Run
     - Depth
     - Latest scenario (step)
   * - ``order``
     - 20
     - frame after a bad verdict (16)
   * - ``lost``
     - 18
     - number accounted for by a lost report only (17)
   * - ``dup``
     - 18
     - frame after a bad verdict (16)
   * - ``progress``
     - 24
     - freeze run of 5 cycles (22)

The ledger credits a lost report from the cycle after it is taken, and the gap entry stays open until then. The earliest report is at step 16, so the first number that only its lost report accounts for appears at step 17 (``c_lost_only``), and 18 is the least depth at which ``f_lost_none`` checks it.

Results
-------

The bounded proofs (``order``, ``lost``, ``dup`` and ``progress``) use the ``abc bmc3`` engine, and their cover runs use smtbmc with yices. For abc the script maps memories and cells itself and turns every undriven or ``x`` bit into a free input, which can only add behaviour. The scheduler harness is proved by k-induction with smtbmc and the invariants written next to its properties (``f_inv_*``). The cover runs give the step at which each scenario is first reached.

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
     - 75 s
     - 900 s
     - 
   * - ``order`` cover
     - 20
     - pass
     - 14 s
     - 600 s
     - second in-order frame (11), bad verdict (12), frame after a bad verdict (16)
   * - ``lost`` bmc
     - 18
     - pass
     - 137 s
     - 1,500 s
     - 
   * - ``lost`` cover
     - 18
     - pass
     - 27 s
     - 600 s
     - session change (10), fill frame (15), lost report (16), number accounted for by a lost report only (17)
   * - ``dup`` bmc
     - 18
     - pass
     - 95 s
     - 1,200 s
     - 
   * - ``dup`` cover
     - 18
     - pass
     - 13 s
     - 600 s
     - frame after a bad verdict (16)
   * - ``progress`` bmc
     - 24
     - pass
     - 51 s
     - 600 s
     - 
   * - ``progress`` cover
     - 24
     - pass
     - 41 s
     - 600 s
     - held entry freed (13), give-up (15), split of a running gap (16), retry accepted (17), freeze run of 5 cycles (22)
   * - ``sched`` prove
     - 4 (induction)
     - pass
     - 16 s
     - 600 s
     - 
   * - ``sched`` prove_timed
     - 4 (induction)
     - pass
     - 17 s
     - 600 s
     - 
   * - ``sched`` cover
     - 12
     - pass
     - 2 s
     - 600 s
     - four entries with a request due (6), a split while a timeout runs (6), retry accepted (9)

The times were measured by ``make formal`` on a shared machine of 8 cores at a load average between 6 and 9, with three runs side by side. The whole target took 186 s of wall time. At this load the Yosys steps that build the model take about one minute of each bounded run, and the solver takes the rest. Each guard is at least twice the measured time. The target was not timed at a higher load, beside a build of the testbench or beside the whole test command of ``.ci/run``.

Most of the time of a bounded run goes to the last few steps, each of which takes about twice as long as the one before. On the ``lost`` model, the 64-bit compares and adders of the ledger and the ``lost`` harness were 192 of the 246 such cells before the harness arithmetic was narrowed to 5 bits. With the narrowed harness, smtbmc with yices took 384 s to depth 17, and ``abc bmc3`` took 275 s of solver time to depth 18, at load averages between 20 and 32. With smtbmc, boolector was no faster than yices, and ``btormc`` had reached only bound 14 of ``lost`` after 5 minutes. abc pdr did not converge on the ordering proof within 10 minutes, nor on the contract, where it was stopped after 8 minutes at frame 10.

Mutant checks were run by hand on copies of the harnesses. These are deliberate test bugs and are not part of ``make formal``. With the lost report removed from what accounts for a number in ``f_lost_none``, the ``lost`` bmc at depth 18 fails at step 17, so the run checks the case of a number that only its lost report accounts for. With the wait bound of ``f_sched_due`` lowered to 8 cycles, a 14-step bmc of the scheduler harness fails. Lowered by one cycle (to 13), the proof still passes, because in this harness a request left over from a freed entry has always been accepted before the entry can be made real again. With the freeze limit of the contract set to 3 cycles, the ``progress`` bmc fails at step 17: a fill frame holds the freeze of its gap from its dispatch to its ``FRAME_END``, 4 cycles.

The retry of the upper part of a split is not bounded by ``REQ_TIMEOUT`` + 5 x (K + 2) cycles after the parent's last accepted request. The upper part takes over a pending retry of its parent and its own wait starts at the split, so the two waits can add up. The life limit still applies to the upper part.

Not covered
-----------

The window limit (``WINDOW`` and the ``spc_*`` limit) cannot be reached with sequence numbers below 8. Frames of more than two messages or two words, line FIFO addressing and frame data are not modelled. The ordering proof is the only one with three sessions, so retirement of more than one session is checked there only. Scenarios longer than the depth of a run, such as several gaps open at once with retries, or a gap opened, filled and then opened again, are not covered by the ordering and ledger proofs.
