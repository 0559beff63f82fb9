Protocol models
===============

Two Murphi models check the recovery protocol and the speculation pipeline
before their RTL is written. Both are explicit-state models for rumur and run
with ``make model``, which calls ``dv/proto/run_model.sh`` once per model. A
model passes only when its verifier completes the whole state space and
reports no error. An invariant, an assertion, a deadlock, a cover point that
is never reached, a crash or a run past 300 seconds fails it.

Gap protocol model
------------------

``dv/proto/sfh_gap_protocol.m`` contains the exchange, lines A and B, the
arbiter side of the block and the host's request agent.

The exchange numbers its messages 0 to 3 and may restart its session once.
Both sessions share one numbering in the model, so the first number of the
new session is simply the next one the exchange sends. Each line carries
frames of one or two messages, loses any frame, and may cut the stream at
different frame boundaries from the other line, which gives partly
overlapping frames. Line B is never ahead of line A. A frame with a bad FCS
is dropped before use, so the model treats it as a lost frame.

The arbiter holds ``expected``, a two-entry gap table, the overhang of
decision 4 and the highest lost sequence number. A gap opens in B-wait and
holds the frame that revealed it. B-wait expiry makes it real, moves
``expected`` past it and offers a request. A timeout retries the request
once (retry limit 1) and the next timeout declares the gap lost. A lost gap,
a session change or the window limit makes every symbol stale. Requests go
to the agent through a two-entry channel. The agent keeps one request, and
answers it in full, in full twice (a duplicate), partially from its first
number, late, or never. Once it has seen a lost interval it may send one
snapshot record for either symbol as of any number it has published. The
recovery stream holds one item and is backpressured.

The following are checked in every state or at the step where they can fail.

=============================================  ====================================================
Check                                          Form
=============================================  ====================================================
No number is delivered twice                   assertion at delivery
No late fill is delivered                      assertion at delivery, inside a lost interval
Commit is in order and complete                every number below the commit point is delivered or
                                               lost, checked as the commit point advances
No trusted symbol misses a message             a symbol that is not stale has no lost message above
                                               the point its last snapshot covers
Gap table consistency                          gaps are disjoint, real gaps lie below ``expected``,
                                               at most one gap is in B-wait
Progress                                       liveness: from every state a state with no open gap
                                               is reachable, and each gap sees at most two timeouts
Deadlock                                       every state has a successor, the only end state is
                                               the finished stream with nothing outstanding
=============================================  ====================================================

Cover points confirm that the model reaches two real gaps at once, a full
request channel, a repeated answer, a restore by snapshot, a session change
with a gap open, and the end of the stream after a lost interval.

Speculation model
-----------------

``dv/proto/sfh_speculation.m`` models sfh_spc and the bank accesses of sfh_fv
one cycle per firing of a clock rule. The arbiter side feeds one item at a
time: a cut-through frame of one or two provisional messages followed by its
verdict, a gap marker, post-gap messages, fills, a lost marker or a snapshot
record. A frame whose verdict will be bad may carry a wrong symbol in any
message, which covers a corrupted locator. Messages are numbered 0 to 3 for
two symbols.

The model runs in two configurations, each listed in a ``-- run:`` line of
the model and set by ``run_model.sh`` in a copy under ``build/proto``. The
first has two gap entries and no lost gaps or snapshots (``NGAP=2
LOSSES=0``), so walks start from poisoned symbols. The second has one gap
entry with lost gaps and snapshots (``NGAP=1 LOSSES=1``), so walks start
from restoring symbols and meet restores. Both together with the chase
below did not fit in the memory of the build machine, so two open gaps are
not checked together with lost gaps and snapshots. The third test case below
needs both, and was found by the earlier form of the model, in which a walk
read and decided one row per clock and both were present.

The block side holds, for each symbol, its state (clean, speculative,
poisoned, lagging, restoring, stale), ``ver``, the provisional bit, a bit
telling that the other bank has been rebuilt by a walk, the chain head and
tail, the walk context and the one-frame undo entry. The replay buffer has
one row per sequence number with its symbol, link and linked bit. The scan
pointer, its target and the commit point follow the architecture. The
fair-value pipeline has a read stage and a write stage with forwarding on
symbol and physical bank. Live items have priority, then the candidates of
the walks, then the scan.

Each lagging symbol has a walk context that chases its chain as sfh_spc
does. A clock has a read stage and a state-bit stage. The read stage works on
the state at the start of the clock, so it sees a tail written in the
previous clock, as the tail copy of a context does. It makes one of these
reads: a relink, which reads the link of the last row read, or a row read,
which reads a row and its link, or a finish step, which carries the slot of
the last row read. The link returns in the next clock and is used as the next
row address when it lies below the mirror of ``expected`` and the row's bank
is free, and is kept in the context otherwise. A row read at the chain tail
returns no link. Rows and finish steps go into a candidate queue of two
entries and are decided at the state-bit stage in a later clock, in the
order they were read. The finish step flips the symbol only if the chain tail
still equals the slot it carries. Relinks go first, then closing contexts,
then the scan, then the other contexts in symbol order, and a row read waits
while the live row write of the same clock may use its bank.

A context is caught up when it has a row read or kept, keeps no row below the
mirror, receives no link below the mirror in that clock, and has no relink
left over from the previous good verdict. At a good verdict every caught-up
context becomes closing. A live message of a closing symbol then waits, and a
live item that follows another live item waits while a candidate is queued.
A bad verdict drops every kept row that came from a link read, and the
chase resumes from the last row read. A restore that moves the scan pointer
back drops every queued candidate and link read, and each walk resumes after
its last decided row, or at its chain head if it has decided none. It keeps
its hold, and one that was not caught up is not caught up again before its
relink. A clock in which the record stream stalls makes its reads but
decides nothing.

The state-bit stage of the RTL decides from copies that the read-ahead stage
loaded in the clock before. A copy is the state bits and chain pointers that
its symbol held at the start of that clock, passed through the next-state
function of ``sfh_spc_state``: the decision's own write when it is for the
same symbol, otherwise the bulk changes of the clock (stale, verdict flip,
provisional clear, last-gap flip, scan end). The model does not hold the
copies. Instead every clock checks, for each symbol that its decision does
not write, that the state bits and chain pointers after the clock equal the
function applied to those before it. A copy formed this way therefore equals
the state its candidate is decided with, whatever symbol it was read for, so
this covers a held live item that is read again in every clock, a bad
verdict or a lost interval decided in the clock of a read, and a candidate
read while another decision runs. Which symbol a copy is read for is checked
by the bound checker in simulation, not here.

The read-ahead stage also adds waits, and the model takes them. In the clock
after a jump of the scan pointer (a lost interval, the end of the scan, a
restore that moves the pointer back, or a good verdict that moves an idle
scan pointer to ``expected``), a fill message, a lost marker, a snapshot
record and a scan step wait. The end of the scan also waits in the clock
after a jump, after a raise of the scan target by a stored fill or a restore,
and after a gap opens or closes. The live item waits in the clock after the
unwind of a bad verdict.

A bank holds the number of the last message applied to it. Each write
carries the value its message expects to find, which is the in-order
predecessor of that symbol for the committed bank and the last message of
that symbol to have arrived for the other bank. The write stage skips a row
at or below the applied point and otherwise asserts that the value read
equals the expected one. A write that is out of order, repeated, or skips a
message therefore fails at the cycle it happens.

=============================================  ====================================================
Check                                          Form
=============================================  ====================================================
Order, once, nothing skipped                   assertion at every bank write
Committed data                                 invariant: a clean symbol's committed bank equals the
                                               in-order reference whenever the pipeline is empty,
                                               and at the end of the stream every symbol that is
                                               not stale is clean and equal to it
Speculative data                               invariant: a speculative symbol's other bank holds
                                               every message of it that has arrived
Ownership                                      a provisional write never meets a speculative
                                               symbol, a post-gap write never meets a walking one,
                                               and the same bank is never written back to back by
                                               a committed path (fill, scan, snapshot) and a
                                               speculative path (provisional, post-gap, walk)
Provisional bit                                no provisional bit is set while a gap is open
Walk order                                     the rows of a walk are decided from its chain head
                                               in chain order, and a finish step that flips finds
                                               every row of the chain decided
Walk finish                                    a walk whose replay of its last row below a good
                                               cut-through frame precedes that frame's verdict is
                                               closing from the verdict until it flips, and flips
                                               within ``CLOSE_MAX`` counted clocks of the verdict
                                               (stalled clocks are not counted)
Chains                                         appended in increasing order, head never past tail,
                                               the scan only pops a chain head
Read ahead                                     in every clock, each symbol that the decision does
                                               not write changes its state bits and chain pointers
                                               only by the bulk changes of the next-state function
Deadlock                                       every state has a successor
=============================================  ====================================================

Cover points confirm two open gaps with a speculative symbol, a stored fill
waiting for the scan, a walk in progress, a restoring symbol under scan, a
provisional frame appending to a walking symbol, a same-symbol write
forwarded to the read stage, a live message of a closing symbol held, a
finish step that finds the tail moved, a row read behind a finish step of
its own walk, a relink of a closing walk in flight, a relink left over a
good verdict, a full candidate queue while the record stream stalls under a
closing walk, a walk closed before its last row below the frame is
decided, a read a stage ahead meeting a bad verdict that clears a
provisional bit, a read a stage ahead meeting a lost interval that drops a
chain, a held live message read again while a candidate or the scan is
decided, a jump holding a lost marker or a snapshot, a jump holding the
scan, and an unwind holding the next live item.

Results
-------

Both models were run with ``dv/proto/run_model.sh``, the script behind
``make model`` (rumur 2025.02.02, two verifier threads, ``gcc -O2 -mcx16``).
The times are the verifier's wall-clock times without translation and
compilation. The gap model was run on the project build machine. The
speculation model was run on a build machine shared with other jobs (a load
average above 20 on 8 cores), so its times are upper bounds. Its second
configuration needs about 450 MB of memory.

=================================  ============  ================  ========  ======
Model                              States        Rules fired       Time      Result
=================================  ============  ================  ========  ======
sfh_gap_protocol                   1,594,391     8,687,591         35 s      pass
sfh_speculation, NGAP=2 LOSSES=0   234,827       458,288           10 s      pass
sfh_speculation, NGAP=1 LOSSES=1   5,045,618     9,435,319         145 s     pass
=================================  ============  ================  ========  ======

The speculation rows are for the model with the read-ahead check and its
waits, run on a build machine with a load average between 15 and 30 on 8
cores. In the same ``make model`` run the gap model took 255 s for the same
state count. Before the read-ahead was added, the speculation model had
212,019 and 4,698,282 states.

The gap model with numbers 0 to 4 did not finish within 300 seconds (more
than 18 million states explored), so the model uses 0 to 3. The speculation
model clears every bank that nothing reads after each cycle, and every field
of a walk context, link read or queue entry that is not in use. With the
chase in place and both gap entries, lost gaps and snapshots in one
configuration, the verifier had not finished after 6 million states and 257
seconds at about 90 bytes per state, so the model is split in two.

The walk finish bound of the model is ``CLOSE_MAX`` = 14, and a walk that
is still due at the end of its ``CLOSE_MAX``-th counted clock, the
verdict's clock included, fails it. Before the read-ahead was added, both
configurations also passed with ``CLOSE_MAX`` = 7, and the first one with 6
but not with 5, so its longest finish took six counted clocks from the
verdict to the flip. These smaller bounds have not been run on the model
with the read-ahead.

What the models leave out
-------------------------

The gap model is untimed. B-wait expiry, timeouts and answers can happen in
any order, which covers every timed order but not the bound of
timeout × (retries+1) + 64 cycles. That bound belongs to the top-level
tests. With four numbers and two gap entries, no frame is ever dropped for
want of a gap entry and the window limit (``expected`` past the commit point
plus four) is never reached, so decision 4 and the window limit are not
checked here. The agent remembers one request at a time and sends one
snapshot. The symbol of a message is fixed by its number.

The speculation model has one-message gaps, no B-wait and no line B, so it
never opens a gap while a walk is pending, and decision 6 (the walk that
meets a new gap) is not checked. The walk chase is modelled with one
context per lagging symbol, contexts served in symbol order rather than in
the order they became closing, no start step (a new walk holds its chain
head as its kept row), and a read stage, candidate queue and candidate
register folded into a queue of two entries. The undo log of a bad verdict
is unwound in the verdict's own clock, so relinks held back by a long undo
are not covered, and the chain pointers are not compared with the read-ahead
function in that clock. The model has no input port beside the input
register, so a copy read for an arriving item while another is held (the
address choice of the read-ahead stage) is not modelled. The waits after a
jump are one clock after the decision that jumps, while in the RTL the jump
to a new ``expected`` with no gap open is registered one cycle later. The
scan is decided in the clock of its read, so its rows have no read-ahead
copy. A scan end is not taken while a gap marker waits for the unwind,
because the model opens no gap while a walk is pending. The scan decides its rows in the clock it reads them and
only when no walk candidate is queued. The bound is checked in model clocks
(``CLOSE_MAX`` in the model), not in the cycles of the interface, and the
40 cycles after a stall of the record stream, which cover the record path
after the state-bit stage, are not modelled.
The replay buffer does not wrap and has no window limit. The pipeline has
two stages instead of the full depth of sfh_fv, so only the forwarding
between adjacent stages is checked. Snapshot records reach sfh_spc only when
the arbiter accepts them, and the hedge gate and records are not modelled.

Rules of the block settled by the models
----------------------------------------

The following rules were needed for the models to pass or were left open by
the plan. They belong in the specification.

#. A snapshot record is late if its sequence number N is below the highest
   last sequence number of any lost interval of the current session, or
   below the oldest row the replay buffer still holds. The comparison is
   with the highest lost number, not with the interval reported last,
   because gaps can be declared lost out of order (see the first test
   case below).
#. A snapshot with N at or above ``expected`` is accepted. Later messages of
   that symbol at or below N only consume their sequence numbers.
#. In the gap model a gap is filled only from its first missing sequence
   number upward, and messages inside a gap that do not continue the filled
   part come again with the answer to the next request. This is a
   restriction of the model, not of the block, which also stores fills
   beyond the start of a gap and splits a gap filled in the middle.
#. A request carries the gap's current first number and count, so a retry
   after a partial answer asks only for what is still missing. A gap is
   declared lost after the last timeout whether or not the agent accepted
   the request.
#. At a session change the lost-interval record covers every undelivered
   number of the old session and the new session's numbers below its first
   frame. ``expected`` restarts at that frame, which is never held by a
   B-wait of the old session.
#. The first speculative write of a symbol (its first post-gap message, or
   the first row of a walk) reads the committed bank. Later writes read the
   other bank. A per-symbol bit records this, as the provisional bit does
   for the cut-through frame.
#. When the write stage skips a row at or below the applied point, the
   forwarding path carries the value left in the bank, not the value the
   row would have written. Otherwise the next message of the same symbol
   reads a value that was never stored (see the third test case).
#. A restore moves the scan pointer back to N+1 when the pointer is above
   it. The scan pointer is kept apart from the commit point for this,
   because the rows a stale symbol logged between N and the commit point
   would otherwise never be applied. Rescanning is harmless, since rows at
   or below a symbol's applied point are skipped.
#. After the last gap closes, the scan runs through the highest stored fill
   row and the highest logged row of every restoring symbol. At its end a
   poisoned or restoring symbol with rows on its chain becomes lagging and
   walks, and one with an empty chain becomes clean.
#. On a bad verdict, a chain whose saved old tail has been popped by the
   scan in the meantime is emptied, because every row left on it belongs to
   the rejected frame (see the second test case). The chain of a walking
   symbol is never emptied this way, because the scan does not pop it. A
   walk that had read every row below the rejected frame resumes from its
   last row read, and its next finish step finds the restored tail and
   flips.
#. The scan and the walks never read a row of the cut-through frame in
   flight, and the rows of a rejected frame are never read before the
   retransmission rewrites them.
#. A finish step carries the slot of the tail row it was sent for and flips
   only if the chain tail still equals it. The model reaches the case that
   needs it, a row appended after the finish step was sent and read behind
   it, and the step then leaves the symbol lagging.
#. A walk closes only at a good verdict that finds it caught up, and from
   then on the next live message of its symbol waits for the flip. Holding
   it at an earlier point could wait on a row of the frame in flight, whose
   verdict is behind the held message.
#. A restore that moves the scan pointer back rewinds every walk to its last
   decided row. A closing walk keeps its hold, and the finish bound of the
   interface is checked across the restore (see the fourth test case). The
   model reaches a restore under a walk that is due.

Test cases from the counterexamples
-----------------------------------

Each case lists the situation, the stimulus and the expected outcome. The
sequence numbers are those of the model. Symbol X and symbol Y are any two
distinct symbols.

Snapshot after gaps lost out of order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gap model found this with the decision as first worded ("below the last
sequence number of the newest lost interval", read as the interval reported
last). Its trace had 17 steps and ended with a trusted symbol missing
message 2.

=================  ========================================================
Situation          Session 1, ``expected`` 0, no gap open. Messages 0 and 2
                   are for symbol X, messages 1 and 3 for symbol Y.
Stimulus           Drop message 0 on both lines and deliver 1, so gap G1
                   (0) becomes real. Drop 2 on both lines and deliver 3,
                   so gap G2 (2) becomes real. Leave both requests
                   unanswered and let G2 be declared lost before G1 (for
                   instance by holding G1's first request back until G2
                   has timed out). Then let G1 be declared lost. Send a
                   snapshot record for X as of N = 0 on the recovery
                   stream.
Expected outcome   The record is discarded and counted as late. X stays
                   stale and emits no hedge. A later snapshot for X with
                   N at or above 2 restores it.
=================  ========================================================

Bad verdict after the scan popped the saved tail
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The speculation model found this with the undo log as the plan describes it
(restore the saved old tail). Its trace ended with a chain whose head was
the rejected row and whose tail was a row no longer on it.

=================  ========================================================
Situation          No gap open. Message 0 is for symbol Y, messages 1, 2
                   and 3 for symbol X.
Stimulus           Gap G1 (0) becomes real. Message 1 arrives post-gap, so
                   X is speculative with row 1 on its chain. Gap G2 (2)
                   becomes real. The fill for G2 arrives first, is stored,
                   and X becomes poisoned. The fill for G1 arrives, the
                   last gap closes and the scan starts. While the scan has
                   not yet reached row 1, line A delivers message 3 for X
                   cut-through with a bad FCS. The scan pops row 1 before
                   the verdict. Message 3 is then delivered again with a
                   good FCS.
Expected outcome   After the bad verdict X's chain is empty. X becomes
                   lagging and then clean, or clean directly, and its
                   committed state equals the reference model with 1, 2
                   and 3 applied once each in order. No walk hangs and no
                   row is applied twice.
=================  ========================================================

Skipped write forwarded to the next message
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The speculation model found this when the write stage forwarded the value a
skipped row would have written. The committed bank of the restored symbol
went back from message 3 to message 2.

=================  ========================================================
Situation          Message 0 is for symbol Y, messages 1, 2 and 3 for
                   symbol X.
Stimulus           Gap G1 (0) becomes real and message 1 arrives post-gap.
                   G1 is declared lost and every symbol becomes stale. Gap
                   G2 (2) becomes real. A snapshot for X as of N = 1
                   arrives and X is restoring. Gap G3 (3) becomes real.
                   The fill for G2 arrives and is stored. G3 is declared
                   lost and X is stale again. A snapshot for X as of N = 3
                   arrives, and the scan then reaches rows 1 and 2 of X in
                   consecutive cycles.
Expected outcome   Rows 1 and 2 are skipped because they lie at or below
                   the applied point, and X's committed state stays the
                   snapshot's. No message of X is applied twice or after a
                   later one.
=================  ========================================================

Restore during a closing walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The speculation model found this with the finish bound as the interface
states it. The trace ended with a walk under the bound that was no longer
closing, because a restore of another symbol had restarted it. The same
restart before the verdict leaves a walk that has replayed its last row
below the frame without a hold at that verdict.

=================  ========================================================
Situation          Messages 1 and 2 are for symbol X. Gap G1 (0) has been
                   declared lost, so X and Y are stale, and ``L`` is 0.
Stimulus           A snapshot for X as of N = 0 arrives, and X is
                   restoring. Message 1 arrives cut-through with a good
                   FCS and is logged on X's chain. The scan ends and X
                   walks. Message 2 for X arrives cut-through with a good
                   FCS, and the walk replays row 1 before its ``VERDICT``
                   record, so X is caught up at that verdict. Before X's
                   ``SYM_COMMIT`` record, a snapshot for Y as of N = 0
                   arrives, which moves the scan pointer back to 1.
Expected outcome   By the interface, X's ``SYM_COMMIT`` record goes out at
                   most ``2n + 40`` cycles after the ``VERDICT`` record of
                   message 2, because only a bad ``VERDICT``, ``LOST`` or
                   ``SESSION`` record lifts the bound. The restore restarts
                   X's walk at row 1 and ends its hold, so with a long
                   chain and a message of X in every frame the record
                   comes later. Either the interface lists a restore that
                   moves the scan pointer back among the exceptions, or a
                   closing walk keeps its place and its hold across the
                   restore. The design does the latter.
=================  ========================================================

Running the models
------------------

``make model`` is not part of CI. It needs the Debian package ``rumur`` and
gcc. Each model is translated to C with two verifier threads, unpacked
states (faster, at the cost of memory) and rumur's ``stuck`` deadlock
detection, in which only the finished stream may idle. It
is compiled with ``-O2 -mcx16`` and run with a limit of 300 seconds
(``MODEL_TIMEOUT`` changes it). The generated C
and the verifier log stay in ``build/proto``.
