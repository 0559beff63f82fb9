-- Gap request, retry, fill, lost-interval and snapshot protocol between the
-- arbiter side of the block and the host's request agent.
--
-- Sequence numbers of both sessions share one numbering in the model: the
-- exchange restarts at xstart, and every number below xstart belongs to
-- session 1. The stream ends at MAXSEQ, which replaces the 64-bit wrap.

const
  MAXSEQ : 3;
  NGAP : 2;
  RETRY : 1;
  NSYM : 2;
  WINDOW : 4;
  REQ_DEPTH : 2;
  REC_DEPTH : 1;
  HOST_DEPTH : 1;
  MAXFRAME : 2;
  NSNAP : 1;

type
  seq_t : 0..MAXSEQ;
  ptr_t : 0..MAXSEQ + 1;
  gap_id : 0..NGAP - 1;
  sym_t : 0..NSYM - 1;
  line_t : 0..1;
  sess_t : 1..2;
  try_t : 0..RETRY;
  req_id : 0..REQ_DEPTH - 1;
  rec_id : 0..REC_DEPTH - 1;
  host_id : 0..HOST_DEPTH - 1;
  len_t : 0..MAXFRAME;

  gap_state : enum { gap_free, gap_bwait, gap_real };

  gap_entry : record
    st : gap_state;
    first : ptr_t;
    last : seq_t;
    tries : try_t;
    req_pending : boolean;
  end;

  request : record
    sess : sess_t;
    first : seq_t;
    last : seq_t;
  end;

  host_entry : record
    valid : boolean;
    sess : sess_t;
    first : seq_t;
    last : seq_t;
    repeated : boolean;
  end;

  rec_kind : enum { rec_fill, rec_snap };

  rec_item : record
    kind : rec_kind;
    sess : sess_t;
    first : seq_t;
    last : seq_t;
    sym : sym_t;
  end;

var
  -- exchange and lines
  xsess : sess_t;
  xstart : ptr_t;
  line_ptr : array [line_t] of ptr_t;
  line_len : array [line_t] of len_t;

  -- arbiter
  sess : sess_t;
  expd : ptr_t;
  gaps : array [gap_id] of gap_entry;
  overhang : ptr_t;
  lost_high : ptr_t;
  stale : array [sym_t] of boolean;
  applied_cover : array [sym_t] of ptr_t;

  -- channels
  req_q : array [req_id] of request;
  req_count : 0..REQ_DEPTH;
  rec_q : array [rec_id] of rec_item;
  rec_count : 0..REC_DEPTH;

  -- request agent
  host_req : array [host_id] of host_entry;
  host_saw_lost : boolean;
  snaps_left : 0..NSNAP;

  -- in-order reference
  delivered : array [seq_t] of boolean;
  lost : array [seq_t] of boolean;
  committed : ptr_t;

function sym_of(n : seq_t) : sym_t;
begin
  return n % NSYM;
end;

function frame_sess(first : seq_t) : sess_t;
begin
  if xsess = 2 & first >= xstart then
    return 2;
  endif;
  return 1;
end;

function has_bwait() : boolean;
begin
  return exists g : gap_id do gaps[g].st = gap_bwait endexists;
end;

function has_free() : boolean;
begin
  return exists g : gap_id do gaps[g].st = gap_free endexists;
end;

function has_real() : boolean;
begin
  return exists g : gap_id do gaps[g].st = gap_real endexists;
end;

function no_gap_open() : boolean;
begin
  return forall g : gap_id do gaps[g].st = gap_free endforall;
end;

function commit_point() : ptr_t;
var c : ptr_t;
begin
  c := expd;
  for g : gap_id do
    if gaps[g].st != gap_free & gaps[g].first < c then
      c := gaps[g].first;
    endif;
  endfor;
  return c;
end;

function oldest_real() : gap_id;
var best : gap_id;
var found : boolean;
begin
  found := false;
  for g : gap_id do
    if gaps[g].st = gap_real then
      if !found | gaps[g].first < gaps[best].first then
        best := g;
        found := true;
      endif;
    endif;
  endfor;
  assert found "no real gap to pick";
  return best;
end;

procedure free_gap(g : gap_id);
begin
  gaps[g].st := gap_free;
  undefine gaps[g].first;
  undefine gaps[g].last;
  undefine gaps[g].tries;
  undefine gaps[g].req_pending;
end;

procedure all_stale();
begin
  for s : sym_t do
    stale[s] := true;
    applied_cover[s] := 0;
  endfor;
  host_saw_lost := true;
end;

procedure mark_lost(first : seq_t; last : seq_t);
begin
  for n := first to last do
    assert !delivered[n] "a delivered message is reported lost";
    lost[n] := true;
  endfor;
  if last + 1 > lost_high then
    lost_high := last + 1;
  endif;
  all_stale();
end;

procedure declare_lost(g : gap_id);
begin
  mark_lost(gaps[g].first, gaps[g].last);
  free_gap(g);
end;

procedure advance_commit();
var c : ptr_t;
begin
  c := commit_point();
  assert c >= committed "commit point moved back";
  while committed < c do
    assert delivered[committed] | lost[committed]
      "sequence number committed without delivery or lost report";
    committed := committed + 1;
  endwhile;
end;

procedure tidy();
begin
  for g : gap_id do
    if gaps[g].st != gap_free then
      if gaps[g].first > gaps[g].last then
        free_gap(g);
      endif;
    endif;
  endfor;

  -- window limit
  while has_real() & expd > commit_point() + WINDOW do
    declare_lost(oldest_real());
  endwhile;
  assert expd <= commit_point() + WINDOW "window limit passed";

  if overhang != 0 & overhang <= expd then
    overhang := 0;
  endif;

  advance_commit();
end;

procedure deliver_one(n : seq_t);
begin
  assert !delivered[n] "sequence number delivered twice";
  assert !lost[n] "late fill delivered inside a lost interval";
  delivered[n] := true;
end;

-- keep rule: the first missing number of an open gap, or expected
procedure deliver_frame(first : seq_t; last : seq_t; live : boolean);
var kept : boolean;
begin
  for n := first to last do
    kept := false;
    for g : gap_id do
      if gaps[g].st != gap_free then
        if gaps[g].first = n & n <= gaps[g].last then
          deliver_one(n);
          gaps[g].first := n + 1;
          kept := true;
        endif;
      endif;
    endfor;
    if live & n = expd then
      if !kept then
        deliver_one(n);
      endif;
      expd := n + 1;
    elsif n > expd then
      error "frame beyond expected reached the keep rule";
    endif;
    if !live then
      assert n < expd "recovery frame beyond expected";
    endif;
  endfor;
  tidy();
end;

procedure open_gap(first : seq_t; last : seq_t);
var done : boolean;
begin
  done := false;
  for g : gap_id do
    if !done & gaps[g].st = gap_free then
      gaps[g].st := gap_bwait;
      gaps[g].first := first;
      gaps[g].last := last;
      gaps[g].tries := 0;
      gaps[g].req_pending := false;
      done := true;
    endif;
  endfor;
  assert done "no free gap entry";
end;

procedure session_change(first : seq_t);
begin
  for g : gap_id do
    if gaps[g].st != gap_free then
      declare_lost(g);
    endif;
  endfor;
  if expd < first then
    mark_lost(expd, first - 1);
  else
    all_stale();
  endif;
  if first > lost_high then
    lost_high := first;
  endif;
  expd := first;
  sess := 2;
  overhang := 0;
  advance_commit();
end;

function line_held(l : line_t) : boolean;
var first : seq_t;
begin
  first := line_ptr[l] - line_len[l];
  return frame_sess(first) = sess & first > expd & has_bwait();
end;

function snapshot_late(n : seq_t) : boolean;
begin
  if expd >= WINDOW & n < expd - WINDOW then
    return true;
  endif;
  return n + 1 < lost_high;
end;

startstate "reset"
begin
  xsess := 1;
  xstart := 0;
  for l : line_t do
    line_ptr[l] := 0;
    line_len[l] := 0;
  endfor;
  sess := 1;
  expd := 0;
  for g : gap_id do
    free_gap(g);
  endfor;
  overhang := 0;
  lost_high := 0;
  for s : sym_t do
    stale[s] := false;
    applied_cover[s] := 0;
  endfor;
  for r : req_id do
    undefine req_q[r];
  endfor;
  for r : host_id do
    host_req[r].valid := false;
    undefine host_req[r].sess;
    undefine host_req[r].first;
    undefine host_req[r].last;
    undefine host_req[r].repeated;
  endfor;
  req_count := 0;
  for r : rec_id do
    undefine rec_q[r];
  endfor;
  rec_count := 0;
  host_saw_lost := false;
  snaps_left := NSNAP;
  for n : seq_t do
    delivered[n] := false;
    lost[n] := false;
  endfor;
  committed := 0;
end;

-- exchange

rule "exchange restarts its session"
  xsess = 1 & line_ptr[0] <= MAXSEQ & line_ptr[1] <= MAXSEQ
==>
begin
  xsess := 2;
  if line_ptr[0] > line_ptr[1] then
    xstart := line_ptr[0];
  else
    xstart := line_ptr[1];
  endif;
end;

-- lines A and B

ruleset l : line_t; k : 1..MAXFRAME do
  rule "line frame arrives"
    line_len[l] = 0 & line_ptr[l] + k - 1 <= MAXSEQ
    & (l = 0 | line_ptr[1] + k <= line_ptr[0])
    & frame_sess(line_ptr[l]) = frame_sess(line_ptr[l] + k - 1)
  ==>
  begin
    line_ptr[l] := line_ptr[l] + k;
    line_len[l] := k;
  end;

  rule "line frame lost"
    line_len[l] = 0 & line_ptr[l] + k - 1 <= MAXSEQ
    & (l = 0 | line_ptr[1] + k <= line_ptr[0])
    & frame_sess(line_ptr[l]) = frame_sess(line_ptr[l] + k - 1)
  ==>
  begin
    line_ptr[l] := line_ptr[l] + k;
  end;
endruleset;

-- arbiter

ruleset l : line_t do
  rule "arbiter takes verified line frame"
    line_len[l] != 0 & !line_held(l)
  ==>
  var first : seq_t;
  var last : seq_t;
  var fs : sess_t;
  begin
    first := line_ptr[l] - line_len[l];
    last := line_ptr[l] - 1;
    fs := frame_sess(first);

    if fs < sess then
      line_len[l] := 0;
    elsif fs > sess then
      session_change(first);
      deliver_frame(first, last, true);
      line_len[l] := 0;
    elsif first > expd then
      if has_free() then
        -- the frame stays at the head of its fifo
        open_gap(expd, first - 1);
      else
        if line_ptr[l] > overhang then
          overhang := line_ptr[l];
        endif;
        line_len[l] := 0;
      endif;
    else
      deliver_frame(first, last, true);
      line_len[l] := 0;
    endif;
  end;
endruleset;

rule "arbiter opens the overhang range"
  overhang > expd & !has_bwait() & has_free()
==>
begin
  open_gap(expd, overhang - 1);
  overhang := 0;
end;

ruleset g : gap_id do
  rule "b-wait expires"
    gaps[g].st = gap_bwait
  ==>
  begin
    assert gaps[g].first = expd "b-wait gap not at expected";
    gaps[g].st := gap_real;
    gaps[g].req_pending := true;
    expd := gaps[g].last + 1;
    tidy();
  end;

  rule "request offered"
    gaps[g].st = gap_real & gaps[g].req_pending & req_count < REQ_DEPTH
  ==>
  begin
    req_q[req_count].sess := sess;
    req_q[req_count].first := gaps[g].first;
    req_q[req_count].last := gaps[g].last;
    req_count := req_count + 1;
    gaps[g].req_pending := false;
  end;

  rule "request times out"
    gaps[g].st = gap_real
  ==>
  begin
    if gaps[g].tries < RETRY then
      gaps[g].tries := gaps[g].tries + 1;
      gaps[g].req_pending := true;
    else
      declare_lost(g);
      tidy();
    endif;
  end;
endruleset;

rule "arbiter takes recovery item"
  rec_count > 0
==>
var item : rec_item;
begin
  item := rec_q[0];
  for r : rec_id do
    if r + 1 < rec_count then
      rec_q[r] := rec_q[r + 1];
    endif;
  endfor;
  rec_count := rec_count - 1;
  undefine rec_q[rec_count];

  if item.sess != sess then
    -- retired or unknown session, counted as late
  elsif item.kind = rec_fill then
    deliver_frame(item.first, item.last, false);
  elsif !stale[item.sym] then
    -- snapshot for a symbol that is not stale, ignored and counted
  elsif snapshot_late(item.first) then
    -- late snapshot, discarded and counted
  else
    stale[item.sym] := false;
    applied_cover[item.sym] := item.first + 1;
  endif;
end;

-- request agent

rule "agent takes request"
  req_count > 0
==>
var req : request;
var stored : boolean;
begin
  req := req_q[0];
  for r : req_id do
    if r + 1 < req_count then
      req_q[r] := req_q[r + 1];
    endif;
  endfor;
  req_count := req_count - 1;
  undefine req_q[req_count];

  stored := false;
  for r : host_id do
    if !stored & !host_req[r].valid then
      host_req[r].valid := true;
      host_req[r].sess := req.sess;
      host_req[r].first := req.first;
      host_req[r].last := req.last;
      host_req[r].repeated := false;
      stored := true;
    endif;
  endfor;
end;

ruleset r : host_id do
  rule "agent never answers"
    host_req[r].valid
  ==>
  begin
    host_req[r].valid := false;
    undefine host_req[r].sess;
    undefine host_req[r].first;
    undefine host_req[r].last;
    undefine host_req[r].repeated;
  end;

  rule "agent answers in full"
    host_req[r].valid & rec_count < REC_DEPTH
  ==>
  begin
    rec_q[rec_count].kind := rec_fill;
    rec_q[rec_count].sess := host_req[r].sess;
    rec_q[rec_count].first := host_req[r].first;
    rec_q[rec_count].last := host_req[r].last;
    undefine rec_q[rec_count].sym;
    rec_count := rec_count + 1;
    host_req[r].valid := false;
    undefine host_req[r].sess;
    undefine host_req[r].first;
    undefine host_req[r].last;
    undefine host_req[r].repeated;
  end;

  rule "agent answers and will repeat"
    host_req[r].valid & !host_req[r].repeated & rec_count < REC_DEPTH
  ==>
  begin
    rec_q[rec_count].kind := rec_fill;
    rec_q[rec_count].sess := host_req[r].sess;
    rec_q[rec_count].first := host_req[r].first;
    rec_q[rec_count].last := host_req[r].last;
    undefine rec_q[rec_count].sym;
    rec_count := rec_count + 1;
    host_req[r].repeated := true;
  end;

  rule "agent answers partially"
    host_req[r].valid & host_req[r].first < host_req[r].last
    & rec_count < REC_DEPTH
  ==>
  begin
    rec_q[rec_count].kind := rec_fill;
    rec_q[rec_count].sess := host_req[r].sess;
    rec_q[rec_count].first := host_req[r].first;
    rec_q[rec_count].last := host_req[r].first;
    undefine rec_q[rec_count].sym;
    rec_count := rec_count + 1;
    host_req[r].first := host_req[r].first + 1;
  end;
endruleset;

ruleset s : sym_t; n : seq_t do
  rule "agent sends snapshot record"
    host_saw_lost & snaps_left > 0 & rec_count < REC_DEPTH
    & (n < line_ptr[0] | n < line_ptr[1])
  ==>
  begin
    if xsess = 2 & n < xstart then
      -- the exchange only serves snapshots of its current session
    else
      rec_q[rec_count].kind := rec_snap;
      rec_q[rec_count].sess := xsess;
      rec_q[rec_count].first := n;
      undefine rec_q[rec_count].last;
      rec_q[rec_count].sym := s;
      rec_count := rec_count + 1;
      snaps_left := snaps_left - 1;
    endif;
  end;
endruleset;

rule "stream finished"
  line_ptr[0] = MAXSEQ + 1 & line_ptr[1] = MAXSEQ + 1
  & line_len[0] = 0 & line_len[1] = 0
  & no_gap_open() & overhang = 0
  & req_count = 0 & rec_count = 0
  & forall r : host_id do !host_req[r].valid endforall
==>
begin
  assert committed = expd "stream finished with uncommitted messages";
end;

-- properties

invariant "committed numbers are delivered or lost"
  forall n : seq_t do
    n < committed -> (delivered[n] | lost[n])
  endforall;

invariant "delivered and lost are exclusive"
  forall n : seq_t do
    !(delivered[n] & lost[n])
  endforall;

invariant "nothing delivered at or beyond expected"
  forall n : seq_t do
    n >= expd -> !delivered[n]
  endforall;

invariant "a trusted symbol has no lost message after its snapshot"
  forall s : sym_t do
    !stale[s] ->
      forall n : seq_t do
        (lost[n] & sym_of(n) = s) -> n < applied_cover[s]
      endforall
  endforall;

invariant "gaps are disjoint and below expected"
  forall g : gap_id do
    gaps[g].st != gap_free ->
      (gaps[g].first <= gaps[g].last
       & (gaps[g].st = gap_real -> gaps[g].last < expd)
       & forall h : gap_id do
           (h != g & gaps[h].st != gap_free) ->
             (gaps[h].last < gaps[g].first | gaps[g].last < gaps[h].first)
         endforall)
  endforall;

invariant "at most one gap in b-wait"
  !(gaps[0].st = gap_bwait & gaps[1].st = gap_bwait);

liveness "every gap closes or is declared lost"
  no_gap_open();

-- reachability of the colliding cases

cover "two real gaps open"
  gaps[0].st = gap_real & gaps[1].st = gap_real;

cover "two requests queued"
  req_count = REQ_DEPTH;

cover "agent will repeat an answer"
  host_req[0].valid & host_req[0].repeated;

cover "symbol restored by a snapshot"
  exists s : sym_t do !stale[s] & applied_cover[s] != 0 endexists;

cover "session changed during a gap"
  sess = 2 & exists n : seq_t do lost[n] & n < xstart endexists;

cover "stream finished after a lost interval"
  line_ptr[0] = MAXSEQ + 1 & no_gap_open()
  & exists n : seq_t do lost[n] endexists;
