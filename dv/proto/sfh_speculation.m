-- Speculation pipeline of sfh_spc and sfh_fv, one rule firing of "clock" per
-- cycle. A bank holds the sequence number of the last message applied plus
-- one, and every write is checked against the in-order predecessor of its
-- message, so a write that is out of order, repeated or skips a message of
-- its symbol fails at once. Walks chase their chains through a link port with
-- one clock of latency and send rows and finish steps through a candidate
-- queue to the state-bit stage. Every clock checks that the state bits and
-- chain pointers after it follow from those before it by the next-state
-- function of the read-ahead copies, with only the decided symbol written.
--
-- run: NGAP=2 LOSSES=0
-- run: NGAP=1 LOSSES=1

const
  MAXSEQ : 3;
  NSYM : 2;
  NGAP : 2;
  -- lost gaps and snapshots on (1) or off (0)
  LOSSES : 1;
  CTMAX : 2;
  -- read stage, queue and candidate register in one
  QMAX : 2;
  -- counted clocks from a good verdict to the flip of a walk it closed
  CLOSE_MAX : 2 * (CTMAX + NSYM + QMAX) + 2;

type
  seq_t : 0..MAXSEQ;
  ptr_t : 0..MAXSEQ + 1;
  sym_t : 0..NSYM - 1;
  bank_t : 0..1;
  gap_id : 0..NGAP - 1;
  sym_flags : array [sym_t] of boolean;

  sym_state : enum { st_clean, st_spec, st_poisoned, st_lagging,
                     st_restoring, st_stale };
  item_kind : enum { it_msg, it_verdict, it_gap, it_lost, it_snap };
  msg_class : enum { cl_prov, cl_post, cl_fill };
  path_t : enum { pa_prov, pa_post, pa_fill, pa_scan, pa_walk, pa_snap };
  cand_kind : enum { ca_row, ca_fin };
  decide_t : enum { dk_live, dk_cand, dk_scan, dk_scan_end, dk_idle, dk_stall };

  cand : record
    kind : cand_kind;
    sym : sym_t;
    slot : seq_t;
  end;

  in_item : record
    kind : item_kind;
    cls : msg_class;
    seq : seq_t;
    sym : sym_t;
    good : boolean;
    gap : gap_id;
  end;

  stage : record
    valid : boolean;
    sym : sym_t;
    bank : bank_t;
    rbank : bank_t;
    seq : seq_t;
    path : path_t;
    newval : ptr_t;
    readval : ptr_t;
    expect : ptr_t;
    checked : boolean;
  end;

  gap_entry : record
    open : boolean;
    first : ptr_t;
    last : seq_t;
  end;

  -- state bits and chain pointers of one symbol, as a read-ahead copy holds them
  sym_bits : record
    st : sym_state;
    ver : bank_t;
    prov : boolean;
    head : ptr_t;
    tail : ptr_t;
  end;

  -- bulk changes of one clock, as the next-state function of sfh_spc sees them
  bulk_t : record
    stale : boolean;
    good : boolean;
    prov_clear : boolean;
    flip : boolean;
    scan_end : boolean;
  end;

var
  -- arbiter side and reference
  sym_of : array [seq_t] of sym_t;
  assigned : array [seq_t] of boolean;
  arb_expd : ptr_t;
  arb_gaps : array [gap_id] of gap_entry;
  ct_active : boolean;
  ct_first : seq_t;
  ct_len : 1..CTMAX;
  ct_sent : 0..CTMAX;
  ct_good : boolean;
  lost_high : ptr_t;
  inq_valid : boolean;
  inq : in_item;

  -- sfh_spc
  st : array [sym_t] of sym_state;
  ver : array [sym_t] of bank_t;
  prov : array [sym_t] of boolean;
  built : array [sym_t] of boolean;
  head : array [sym_t] of ptr_t;
  tail : array [sym_t] of ptr_t;
  closing : array [sym_t] of boolean;
  last_live : boolean;

  -- walk finish bound: running since a good verdict, and the last row
  -- replayed since the symbol became lagging
  due : array [sym_t] of boolean;
  due_age : array [sym_t] of 0..CLOSE_MAX;
  replayed : array [sym_t] of ptr_t;

  -- walk contexts, one per lagging symbol: last row read, next row kept,
  -- finish step in flight, last row decided, relink left over a frame end
  c_read : array [sym_t] of boolean;
  c_row : array [sym_t] of seq_t;
  c_have : array [sym_t] of boolean;
  c_next : array [sym_t] of ptr_t;
  c_fin : array [sym_t] of boolean;
  c_done : array [sym_t] of ptr_t;
  c_late : array [sym_t] of boolean;

  -- link read in flight, with the value the link store returns
  lk_valid : boolean;
  lk_ok : boolean;
  lk_sym : sym_t;
  lk_row : seq_t;
  lk_val : ptr_t;

  -- candidates between the read stage and the state-bit stage
  q_count : 0..QMAX;
  queue : array [0..QMAX - 1] of cand;
  row_written : array [seq_t] of boolean;
  row_linked : array [seq_t] of boolean;
  row_sym : array [seq_t] of sym_t;
  next_row : array [seq_t] of ptr_t;
  undo_valid : array [sym_t] of boolean;
  undo_tail : array [sym_t] of ptr_t;
  gaps : array [gap_id] of gap_entry;
  expd : ptr_t;
  scan_ptr : ptr_t;
  scan_to : ptr_t;
  scanning : boolean;

  -- one-clock waits of the read-ahead stage: after a jump of the scan
  -- pointer, after a raise of its target, and after an unwind
  moved : boolean;
  t_moved : boolean;
  unwound : boolean;

  -- sfh_fv
  bank : array [sym_t] of array [bank_t] of ptr_t;
  s1 : stage;
  s2 : stage;

-- chain end marker
function none() : ptr_t;
begin
  return MAXSEQ + 1;
end;

function ref_before(s : sym_t; m : ptr_t) : ptr_t;
var v : ptr_t;
begin
  v := 0;
  for n : seq_t do
    if n < m & assigned[n] & sym_of[n] = s then
      v := n + 1;
    endif;
  endfor;
  return v;
end;

function in_gap(n : seq_t) : boolean;
begin
  return exists g : gap_id do
    gaps[g].open & gaps[g].first <= n & n <= gaps[g].last
  endexists;
end;

-- last message of s below m that has reached the block
function ref_seen(s : sym_t; m : ptr_t) : ptr_t;
var v : ptr_t;
begin
  v := 0;
  for n : seq_t do
    if n < m & assigned[n] & !in_gap(n) then
      if sym_of[n] = s then
        v := n + 1;
      endif;
    endif;
  endfor;
  return v;
end;

function gap_open() : boolean;
begin
  return exists g : gap_id do gaps[g].open endexists;
end;

function oldest_gap_first() : ptr_t;
var v : ptr_t;
begin
  v := none();
  for g : gap_id do
    if gaps[g].open & gaps[g].first < v then
      v := gaps[g].first;
    endif;
  endfor;
  return v;
end;

function scan_limit() : ptr_t;
begin
  if gap_open() then
    return oldest_gap_first();
  endif;
  return scan_to;
end;

function walk_pending() : boolean;
begin
  return exists s : sym_t do st[s] = st_lagging endexists;
end;

function pipe_empty() : boolean;
begin
  return !s1.valid & !s2.valid;
end;

procedure clear_stage(var x : stage);
begin
  x.valid := false;
  undefine x.sym;
  undefine x.bank;
  undefine x.rbank;
  undefine x.seq;
  undefine x.path;
  undefine x.newval;
  undefine x.readval;
  undefine x.expect;
  undefine x.checked;
end;

procedure clear_chain(s : sym_t);
begin
  head[s] := none();
  tail[s] := none();
  for n : seq_t do
    if row_written[n] & row_sym[n] = s & row_linked[n] then
      row_linked[n] := false;
      next_row[n] := none();
    endif;
  endfor;
end;

procedure write_row(n : seq_t; s : sym_t);
begin
  row_written[n] := true;
  row_linked[n] := false;
  row_sym[n] := s;
  next_row[n] := none();
end;

procedure link_row(n : seq_t; s : sym_t);
begin
  write_row(n, s);
  row_linked[n] := true;
  if head[s] = none() then
    head[s] := n;
  else
    assert tail[s] < n "chain appended out of order";
    next_row[tail[s]] := n;
  endif;
  tail[s] := n;
end;

procedure issue(s : sym_t; rb : bank_t; b : bank_t; n : seq_t; p : path_t;
                v : ptr_t; chk : boolean);
begin
  s1.valid := true;
  s1.sym := s;
  s1.rbank := rb;
  s1.bank := b;
  s1.seq := n;
  s1.path := p;
  s1.newval := v;
  s1.checked := chk;
  undefine s1.readval;
  -- the other bank follows every message that has arrived, the committed
  -- bank follows the in-order stream
  if p = pa_fill | p = pa_scan | p = pa_snap then
    s1.expect := ref_before(s, n);
  else
    s1.expect := ref_seen(s, n);
  endif;
end;

-- a walk context left idle
procedure clear_context(s : sym_t);
begin
  c_read[s] := false;
  undefine c_row[s];
  c_have[s] := false;
  undefine c_next[s];
  c_fin[s] := false;
  undefine c_done[s];
  c_late[s] := false;
end;

procedure end_closing(s : sym_t);
begin
  closing[s] := false;
end;

procedure end_due(s : sym_t);
begin
  due[s] := false;
  undefine due_age[s];
end;

-- a context that ends drops its candidates and its link read
procedure end_walk(s : sym_t);
var k : 0..QMAX;
begin
  k := 0;
  for i : 0..QMAX - 1 do
    if i < q_count then
      if queue[i].sym != s then
        queue[k] := queue[i];
        k := k + 1;
      endif;
    endif;
  endfor;
  for i : 0..QMAX - 1 do
    if i >= k then
      undefine queue[i];
    endif;
  endfor;
  q_count := k;
  if lk_valid & lk_sym = s then
    lk_valid := false;
  endif;
  clear_context(s);
  end_closing(s);
end;

-- A flush for a restore drops the candidates and the link read of a walk,
-- which then resumes after its last decided row, or at its chain head if it
-- has decided none. It stays closing and keeps what it built and its bound.
procedure rewind_walk(s : sym_t; was_caught : boolean);
var done : ptr_t;
var was_closing : boolean;
begin
  done := c_done[s];
  was_closing := closing[s];
  end_walk(s);
  closing[s] := was_closing;
  c_done[s] := done;
  if done = none() then
    c_have[s] := true;
    c_next[s] := head[s];
  else
    c_read[s] := true;
    c_row[s] := done;
    -- one that was behind may lie far behind, so it is not caught up before
    -- its relink
    c_late[s] := !was_caught;
  endif;
end;

-- a walk starts, or restarts, at its chain head
procedure start_walk(s : sym_t);
begin
  end_walk(s);
  c_have[s] := true;
  c_next[s] := head[s];
  c_done[s] := none();
  built[s] := false;
end;

procedure make_stale(s : sym_t);
begin
  if st[s] = st_lagging then
    end_walk(s);
  endif;
  clear_chain(s);
  st[s] := st_stale;
  built[s] := false;
  end_due(s);
  replayed[s] := none();
end;

function any_closing() : boolean;
begin
  return exists s : sym_t do closing[s] endexists;
end;

-- state-bit stage for a message
procedure accept_msg(m : in_item);
var s : sym_t;
var n : seq_t;
var other : bank_t;
begin
  s := m.sym;
  n := m.seq;
  other := 1 - ver[s];

  if m.cls = cl_prov then
    assert !gap_open() "provisional frame while a real gap is open";
    assert st[s] != st_spec "provisional write meets speculative state";
    switch st[s]
    case st_clean:
      write_row(n, s);
      if prov[s] then
        issue(s, other, other, n, pa_prov, n + 1, ct_good);
      else
        issue(s, ver[s], other, n, pa_prov, n + 1, ct_good);
      endif;
      prov[s] := true;
    case st_poisoned, st_lagging, st_restoring:
      if !undo_valid[s] then
        undo_valid[s] := true;
        undo_tail[s] := tail[s];
      endif;
      link_row(n, s);
    case st_stale:
      write_row(n, s);
    endswitch;
    expd := n + 1;

  elsif m.cls = cl_post then
    assert gap_open() "post-gap message with no gap open";
    switch st[s]
    case st_clean:
      link_row(n, s);
      issue(s, ver[s], other, n, pa_post, n + 1, true);
      st[s] := st_spec;
    case st_spec:
      link_row(n, s);
      issue(s, other, other, n, pa_post, n + 1, true);
    case st_poisoned, st_restoring:
      link_row(n, s);
    case st_lagging:
      error "post-gap message for a walking symbol";
    case st_stale:
      write_row(n, s);
    endswitch;
    expd := n + 1;

  else
    if n = scan_ptr & (st[s] = st_clean | st[s] = st_spec | st[s] = st_poisoned) then
      write_row(n, s);
      issue(s, ver[s], ver[s], n, pa_fill, n + 1, true);
      if st[s] = st_spec then
        st[s] := st_poisoned;
      endif;
      scan_ptr := n + 1;
    else
      write_row(n, s);
      if st[s] != st_restoring & st[s] != st_stale then
        st[s] := st_poisoned;
      endif;
      if n + 1 > scan_to then
        scan_to := n + 1;
      endif;
    endif;
    for g : gap_id do
      if gaps[g].open & gaps[g].first = n then
        gaps[g].first := n + 1;
        if gaps[g].first > gaps[g].last then
          gaps[g].open := false;
          undefine gaps[g].first;
          undefine gaps[g].last;
        endif;
      endif;
    endfor;
  endif;
end;

-- last open gap closed: flip every speculative symbol
procedure last_gap_closed();
begin
  for s : sym_t do
    if st[s] = st_spec then
      ver[s] := 1 - ver[s];
      st[s] := st_clean;
      clear_chain(s);
    endif;
  endfor;
  scanning := true;
  if scan_to < scan_ptr then
    scan_to := scan_ptr;
  endif;
end;

-- the replay record of the last row of the chain below n has gone out
function replayed_below(s : sym_t; n : ptr_t) : boolean;
var r : ptr_t;
var last : ptr_t;
begin
  last := none();
  r := head[s];
  while r != none() do
    if r < n then
      last := r;
    endif;
    r := next_row[r];
  endwhile;
  return last != none() & replayed[s] != none() & replayed[s] >= last;
end;

procedure accept_item(m : in_item; caught : sym_flags);
var had_gap : boolean;
begin
  had_gap := gap_open();
  switch m.kind
  case it_msg:
    accept_msg(m);
  case it_verdict:
    for s : sym_t do
      if m.good then
        if prov[s] then
          ver[s] := 1 - ver[s];
        endif;
        -- the bound of the interface starts once the last row below the
        -- frame has been replayed
        if st[s] = st_lagging then
          if !due[s] & replayed_below(s, ct_first) then
            due[s] := true;
            due_age[s] := 0;
          endif;
          if caught[s] then
            closing[s] := true;
          endif;
        endif;
      else
        if undo_valid[s] then
          -- unlink the appends of the rejected frame, and empty the chain
          -- if the scan has popped the old tail meanwhile
          tail[s] := undo_tail[s];
          if tail[s] != none() then
            if !row_linked[tail[s]] then
              tail[s] := none();
            endif;
          endif;
          if tail[s] = none() then
            head[s] := none();
          else
            next_row[tail[s]] := none();
          endif;
          assert !(st[s] = st_lagging & head[s] = none())
            "bad verdict empties the chain of a walk";
        endif;
      endif;
      if !m.good then
        end_due(s);
      endif;
      prov[s] := false;
      undo_valid[s] := false;
      undefine undo_tail[s];
    endfor;
    if !m.good then
      for n : seq_t do
        if n >= ct_first & n < ct_first + ct_len then
          row_written[n] := false;
          row_linked[n] := false;
          undefine row_sym[n];
          next_row[n] := none();
        endif;
      endfor;
      expd := ct_first;
    elsif !scanning & scan_ptr = ct_first then
      scan_ptr := expd;
      scan_to := expd;
    endif;
  case it_gap:
    gaps[m.gap].open := true;
    gaps[m.gap].first := m.seq;
    gaps[m.gap].last := m.seq;
    expd := m.seq + 1;
    if !scanning & scan_ptr = m.seq then
      scan_to := m.seq;
    endif;
  case it_lost:
    gaps[m.gap].open := false;
    undefine gaps[m.gap].first;
    undefine gaps[m.gap].last;
    for s : sym_t do
      make_stale(s);
    endfor;
  case it_snap:
    assert st[m.sym] = st_stale "snapshot for a symbol that is not stale";
    issue(m.sym, ver[m.sym], ver[m.sym], m.seq, pa_snap,
          ref_before(m.sym, m.seq + 1), false);
    st[m.sym] := st_restoring;
    -- logged rows above the snapshot point may lie below the scan pointer,
    -- and moving it back rewinds every walk, which keeps its hold and its
    -- finish bound
    if m.seq + 1 < scan_ptr then
      scan_ptr := m.seq + 1;
      for s : sym_t do
        if st[s] = st_lagging then
          rewind_walk(s, caught[s]);
        endif;
      endfor;
    endif;
    scanning := true;
    for n : seq_t do
      if row_written[n] & row_sym[n] = m.sym & n > m.seq & n + 1 > scan_to then
        scan_to := n + 1;
      endif;
    endfor;
  endswitch;
  if had_gap & !gap_open() then
    last_gap_closed();
  endif;
end;

-- scan step: one slot
procedure scan_step();
var n : seq_t;
var s : sym_t;
begin
  n := scan_ptr;
  if row_written[n] then
    s := row_sym[n];
    if st[s] = st_spec | st[s] = st_poisoned | st[s] = st_restoring then
      issue(s, ver[s], ver[s], n, pa_scan, n + 1, true);
      if row_linked[n] then
        assert head[s] = n "scan applied a linked row that is not the chain head";
        head[s] := next_row[n];
        row_linked[n] := false;
        next_row[n] := none();
        if head[s] = none() then
          tail[s] := none();
        endif;
      endif;
    endif;
  endif;
  scan_ptr := n + 1;
end;

procedure scan_finish();
begin
  scanning := false;
  for s : sym_t do
    if st[s] = st_poisoned | st[s] = st_restoring then
      if head[s] = none() then
        st[s] := st_clean;
      else
        st[s] := st_lagging;
        replayed[s] := none();
        start_walk(s);
      endif;
    endif;
  endfor;
  scan_ptr := expd;
  scan_to := expd;
end;

-- a row reaches the state-bit stage: the first row reads the committed bank
procedure walk_row(s : sym_t; n : seq_t);
var b : bank_t;
begin
  if c_done[s] = none() then
    assert head[s] = n "walk does not start at its chain head";
  else
    assert next_row[c_done[s]] = n "walk row out of chain order";
  endif;
  b := 1 - ver[s];
  if built[s] then
    issue(s, b, b, n, pa_walk, n + 1, true);
  else
    issue(s, ver[s], b, n, pa_walk, n + 1, true);
  endif;
  built[s] := true;
  c_done[s] := n;
  if replayed[s] = none() | replayed[s] < n then
    replayed[s] := n;
  endif;
end;

-- a finish step flips only if the tail is still the row it carries
procedure walk_finish(s : sym_t; slot : seq_t);
begin
  if tail[s] = slot then
    assert c_done[s] = tail[s] "finish step flips with a row of the chain not replayed";
    assert built[s] "walk finishes without a row replayed";
    ver[s] := 1 - ver[s];
    st[s] := st_clean;
    built[s] := false;
    end_walk(s);
    clear_chain(s);
    end_due(s);
    replayed[s] := none();
  else
    c_fin[s] := false;
  endif;
end;

procedure pop_cand();
begin
  for i : 0..QMAX - 2 do
    queue[i] := queue[i + 1];
  endfor;
  undefine queue[QMAX - 1];
  q_count := q_count - 1;
end;

procedure decide_cand();
var e : cand;
begin
  e := queue[0];
  pop_cand();
  assert st[e.sym] = st_lagging "candidate of an ended walk decided";
  if e.kind = ca_row then
    walk_row(e.sym, e.slot);
  else
    walk_finish(e.sym, e.slot);
  endif;
end;

-- read-ahead copies

procedure read_bits(s : sym_t; var b : sym_bits);
begin
  b.st := st[s];
  b.ver := ver[s];
  b.prov := prov[s];
  b.head := head[s];
  b.tail := tail[s];
end;

-- next value of a copy that its own decision does not write, as the state
-- flops of sfh_spc compute it. A chain dropped by a bulk change clears the
-- chain valid bit, which is an empty chain here.
procedure next_bits(var b : sym_bits; k : bulk_t);
begin
  if k.stale then
    b.st := st_stale;
    b.prov := false;
    b.head := none();
    b.tail := none();
  else
    if k.flip & b.st = st_spec then
      b.st := st_clean;
      b.ver := 1 - b.ver;
      b.head := none();
      b.tail := none();
    elsif k.good & b.prov then
      b.ver := 1 - b.ver;
    endif;
    if k.good | k.prov_clear then
      b.prov := false;
    endif;
    if k.scan_end & (b.st = st_poisoned | b.st = st_restoring) then
      if b.head = none() then
        b.st := st_clean;
      else
        b.st := st_lagging;
      endif;
    endif;
  endif;
end;

-- items that compare with the commit point or the scan pointer wait one
-- clock after a jump of either
function uses_offset() : boolean;
begin
  return inq.kind = it_lost | inq.kind = it_snap
         | (inq.kind = it_msg & inq.cls = cl_fill);
end;

-- mirror of expected: rows of the cut-through frame in flight lie above it
function mirror() : ptr_t;
begin
  if ct_active | (inq_valid & inq.kind = it_verdict) then
    return ct_first;
  endif;
  return expd;
end;

function scan_can_step() : boolean;
begin
  return (scanning | gap_open()) & scan_ptr < scan_limit()
         & !(ct_active & scan_ptr >= ct_first);
end;

function scan_can_end() : boolean;
begin
  return scanning & !gap_open() & scan_ptr >= scan_to & !ct_active;
end;

function arrives(s : sym_t) : boolean;
begin
  return lk_valid & lk_ok & lk_sym = s & st[s] = st_lagging;
end;

-- a row is ready to read: a kept next row below the mirror, or a link that
-- returns this clock
function row_ready(s : sym_t) : boolean;
begin
  if st[s] != st_lagging then
    return false;
  endif;
  if c_have[s] then
    return c_next[s] < mirror();
  endif;
  return arrives(s);
end;

function fin_ready(s : sym_t) : boolean;
begin
  return st[s] = st_lagging & c_read[s] & !c_have[s] & !arrives(s) & !c_fin[s]
         & c_row[s] = tail[s];
end;

function relink_ready(s : sym_t) : boolean;
begin
  return st[s] = st_lagging & c_read[s] & !c_have[s] & !arrives(s) & c_row[s] != tail[s];
end;

function caught_up(s : sym_t) : boolean;
begin
  return st[s] = st_lagging & (c_read[s] | c_have[s])
         & !(c_have[s] & c_next[s] < mirror())
         & !(arrives(s) & lk_val < mirror()) & !c_late[s];
end;

-- the live item waits: a message of a closing symbol, or a live item after a
-- live item while a closing walk is open and a candidate is ready
function live_waits() : boolean;
begin
  if !any_closing() then
    return false;
  endif;
  return (inq.kind = it_msg & closing[inq.sym]) | (last_live & q_count > 0);
end;

function live_goes() : boolean;
begin
  return inq_valid & !live_waits() & !unwound & !(moved & uses_offset());
end;

function scan_goes() : boolean;
begin
  return scan_can_step() & !moved;
end;

-- the scan does not end under a gap marker held by a wait, because the model
-- opens no gap while a walk is pending
function end_goes() : boolean;
begin
  return !scan_can_step() & scan_can_end() & !moved & !t_moved
         & !(inq_valid & inq.kind = it_gap);
end;

-- one cycle of the pipeline
function committed_path(p : path_t) : boolean;
begin
  return p = pa_fill | p = pa_scan | p = pa_snap;
end;

procedure advance();
begin
  -- write stage, skipping rows at or below the applied point
  if s2.valid & s2.checked then
    if s2.readval <= s2.seq then
      assert s2.readval = s2.expect
        "bank write does not follow the in-order predecessor";
    else
      -- consumed with no state change, the bank keeps its value
      s2.newval := s2.readval;
    endif;
  endif;

  -- read stage with forwarding from the write stage
  if s1.valid then
    if s2.valid & s2.sym = s1.sym & s2.bank = s1.rbank then
      s1.readval := s2.newval;
    else
      s1.readval := bank[s1.sym][s1.rbank];
    endif;
    if s2.valid & s2.sym = s1.sym & s2.bank = s1.bank then
      assert committed_path(s1.path) = committed_path(s2.path)
        "one bank written by two paths at once";
    endif;
  endif;

  if s2.valid then
    bank[s2.sym][s2.bank] := s2.newval;
  endif;
  s2 := s1;
  clear_stage(s1);
end;

startstate "reset"
begin
  for n : seq_t do
    undefine sym_of[n];
    assigned[n] := false;
    row_written[n] := false;
    row_linked[n] := false;
    undefine row_sym[n];
    next_row[n] := MAXSEQ + 1;
  endfor;
  arb_expd := 0;
  for g : gap_id do
    arb_gaps[g].open := false;
    undefine arb_gaps[g].first;
    undefine arb_gaps[g].last;
    gaps[g].open := false;
    undefine gaps[g].first;
    undefine gaps[g].last;
  endfor;
  ct_active := false;
  undefine ct_first;
  undefine ct_len;
  ct_sent := 0;
  undefine ct_good;
  lost_high := 0;
  inq_valid := false;
  undefine inq;
  for s : sym_t do
    st[s] := st_clean;
    ver[s] := 0;
    prov[s] := false;
    built[s] := false;
    head[s] := MAXSEQ + 1;
    tail[s] := MAXSEQ + 1;
    closing[s] := false;
    due[s] := false;
    undefine due_age[s];
    replayed[s] := MAXSEQ + 1;
    clear_context(s);
    undo_valid[s] := false;
    undefine undo_tail[s];
    bank[s][0] := 0;
    bank[s][1] := 0;
  endfor;
  last_live := false;
  lk_valid := false;
  lk_ok := false;
  undefine lk_sym;
  undefine lk_row;
  undefine lk_val;
  q_count := 0;
  for i : 0..QMAX - 1 do
    undefine queue[i];
  endfor;
  expd := 0;
  scan_ptr := 0;
  scan_to := 0;
  scanning := false;
  moved := false;
  t_moved := false;
  unwound := false;
  clear_stage(s1);
  clear_stage(s2);
end;

-- arbiter side, one item at a time

function arb_gap_open() : boolean;
begin
  return exists g : gap_id do arb_gaps[g].open endexists;
end;

ruleset len : 1..CTMAX; good : boolean do
  rule "cut-through frame starts"
    !inq_valid & !ct_active & !arb_gap_open() & arb_expd + len - 1 <= MAXSEQ
  ==>
  begin
    ct_active := true;
    ct_first := arb_expd;
    ct_len := len;
    ct_sent := 0;
    ct_good := good;
  end;
endruleset;

ruleset s : sym_t do
  rule "cut-through message"
    !inq_valid & ct_active & ct_sent < ct_len
    & (!ct_good | !assigned[ct_first + ct_sent] | sym_of[ct_first + ct_sent] = s)
  ==>
  var n : seq_t;
  begin
    n := ct_first + ct_sent;
    -- a corrupted frame may carry a wrong locator
    if ct_good then
      sym_of[n] := s;
      assigned[n] := true;
    endif;
    inq_valid := true;
    inq.kind := it_msg;
    inq.cls := cl_prov;
    inq.seq := n;
    inq.sym := s;
    undefine inq.good;
    undefine inq.gap;
    ct_sent := ct_sent + 1;
  end;
endruleset;

rule "cut-through verdict"
  !inq_valid & ct_active & ct_sent = ct_len
==>
begin
  inq_valid := true;
  inq.kind := it_verdict;
  inq.good := ct_good;
  undefine inq.cls;
  undefine inq.seq;
  undefine inq.sym;
  undefine inq.gap;
  if ct_good then
    arb_expd := ct_first + ct_len;
  endif;
  ct_active := false;
end;

ruleset g : gap_id; s : sym_t do
  rule "gap becomes real"
    !inq_valid & !ct_active & !arb_gaps[g].open & arb_expd <= MAXSEQ
    & !walk_pending()
  ==>
  begin
    sym_of[arb_expd] := s;
    assigned[arb_expd] := true;
    arb_gaps[g].open := true;
    arb_gaps[g].first := arb_expd;
    arb_gaps[g].last := arb_expd;
    inq_valid := true;
    inq.kind := it_gap;
    inq.seq := arb_expd;
    inq.gap := g;
    undefine inq.cls;
    undefine inq.sym;
    undefine inq.good;
    arb_expd := arb_expd + 1;
  end;
endruleset;

ruleset s : sym_t do
  rule "post-gap message"
    !inq_valid & !ct_active & arb_gap_open() & arb_expd <= MAXSEQ
  ==>
  begin
    sym_of[arb_expd] := s;
    assigned[arb_expd] := true;
    inq_valid := true;
    inq.kind := it_msg;
    inq.cls := cl_post;
    inq.seq := arb_expd;
    inq.sym := s;
    undefine inq.good;
    undefine inq.gap;
    arb_expd := arb_expd + 1;
  end;
endruleset;

ruleset g : gap_id do
  rule "fill message"
    !inq_valid & !ct_active & arb_gaps[g].open
  ==>
  var n : seq_t;
  begin
    n := arb_gaps[g].first;
    inq_valid := true;
    inq.kind := it_msg;
    inq.cls := cl_fill;
    inq.seq := n;
    inq.sym := sym_of[n];
    undefine inq.good;
    undefine inq.gap;
    arb_gaps[g].open := false;
    undefine arb_gaps[g].first;
    undefine arb_gaps[g].last;
  end;

  rule "gap declared lost"
    LOSSES = 1 & !inq_valid & !ct_active & arb_gaps[g].open
  ==>
  begin
    for n : seq_t do
      if n >= arb_gaps[g].first & n <= arb_gaps[g].last then
        if n + 1 > lost_high then
          lost_high := n + 1;
        endif;
      endif;
    endfor;
    inq_valid := true;
    inq.kind := it_lost;
    inq.gap := g;
    undefine inq.cls;
    undefine inq.seq;
    undefine inq.sym;
    undefine inq.good;
    arb_gaps[g].open := false;
    undefine arb_gaps[g].first;
    undefine arb_gaps[g].last;
  end;
endruleset;

ruleset s : sym_t; n : seq_t do
  rule "snapshot record"
    LOSSES = 1 & !inq_valid & !ct_active & st[s] = st_stale & n < arb_expd
    & n + 1 >= lost_high
  ==>
  begin
    inq_valid := true;
    inq.kind := it_snap;
    inq.sym := s;
    inq.seq := n;
    undefine inq.cls;
    undefine inq.good;
    undefine inq.gap;
  end;
endruleset;

-- clock: live items first, then candidates, then the scan

-- a bank that nothing reads is cleared so that dead values do not multiply
-- the state count
procedure canonical();
begin
  for s : sym_t do
    if !(s1.valid & s1.sym = s) & !(s2.valid & s2.sym = s) then
      if st[s] = st_stale then
        bank[s][0] := 0;
        bank[s][1] := 0;
      elsif (st[s] = st_clean & !prov[s]) | st[s] = st_poisoned
            | st[s] = st_restoring | (st[s] = st_lagging & !built[s]) then
        bank[s][1 - ver[s]] := 0;
      endif;
    endif;
    if st[s] = st_stale then
      ver[s] := 0;
    endif;
  endfor;
  if !scanning & !gap_open() then
    scan_to := scan_ptr;
  endif;
  if lk_valid & !lk_ok then
    lk_valid := false;
  endif;
  if !lk_valid then
    lk_ok := false;
    undefine lk_sym;
    undefine lk_row;
    undefine lk_val;
  endif;
end;

-- the read stage works on the state at the start of the clock and takes
-- effect after the decision: a relink first, then closing walks, then the
-- scan, then the other walks, in symbol order. A read of a row waits when the
-- live row write of the clock uses its bank (blk).
procedure clock(d : decide_t; blk : boolean);
var caught : sym_flags;
var relink : boolean;
var rl_sym : sym_t;
var rd : boolean;
var rd_row : boolean;
var rd_sym : sym_t;
var rd_slot : seq_t;
var rd_tail : boolean;
var rd_link : ptr_t;
var close_want : boolean;
var scan_first : boolean;
var arr : sym_flags;
var relink_ok : sym_flags;
var arr_val : ptr_t;
var room : boolean;
var rollback : boolean;
var flush : boolean;
var was_lagging : sym_flags;
var live_msg : boolean;
var pre : array [sym_t] of sym_bits;
var post : sym_bits;
var want : sym_bits;
var live_good : boolean;
var bulk : bulk_t;
var wr : boolean;
var wr_sym : sym_t;
var had_gap : boolean;
var live_kind : item_kind;
var jump : boolean;
var raise : boolean;
var to_before : ptr_t;
begin
  -- what the read-ahead stage reads at the start of the clock, and which
  -- symbol the decision may write
  for s : sym_t do
    read_bits(s, pre[s]);
  endfor;
  wr := false;
  undefine wr_sym;
  if d = dk_live & (inq.kind = it_msg | inq.kind = it_snap) then
    wr := true;
    wr_sym := inq.sym;
  elsif d = dk_cand then
    wr := true;
    wr_sym := queue[0].sym;
  elsif d = dk_scan then
    if row_written[scan_ptr] then
      wr := true;
      wr_sym := row_sym[scan_ptr];
    endif;
  endif;
  had_gap := gap_open();
  live_good := false;
  if d = dk_live then
    live_kind := inq.kind;
    live_good := inq.kind = it_verdict & inq.good;
  else
    undefine live_kind;
  endif;
  to_before := scan_to;
  jump := (d = dk_live & inq.kind = it_lost) | d = dk_scan_end
          | (d = dk_live & inq.kind = it_snap & inq.seq + 1 < scan_ptr)
          | (d = dk_live & inq.kind = it_verdict & inq.good & !scanning
             & scan_ptr = ct_first & !gap_open());

  -- read stage, from the state at the start of the clock
  for s : sym_t do
    caught[s] := caught_up(s);
    arr[s] := arrives(s);
    relink_ok[s] := relink_ready(s);
  endfor;
  if lk_valid then
    arr_val := lk_val;
  else
    arr_val := none();
  endif;
  relink := false;
  undefine rl_sym;
  for s : sym_t do
    if !relink & closing[s] & relink_ready(s) then
      relink := true;
      rl_sym := s;
    endif;
  endfor;
  for s : sym_t do
    if !relink & relink_ready(s) then
      relink := true;
      rl_sym := s;
    endif;
  endfor;
  room := q_count < QMAX;
  close_want := exists s : sym_t do
    closing[s] & (row_ready(s) | fin_ready(s))
  endexists;
  scan_first := scan_can_step() | scan_can_end();
  rd := false;
  rd_row := false;
  undefine rd_sym;
  undefine rd_slot;
  undefine rd_tail;
  undefine rd_link;
  if room then
    for s : sym_t do
      if !rd & (closing[s] | (!close_want & !scan_first))
         & ((row_ready(s) & !relink) | fin_ready(s)) then
        rd := true;
        rd_sym := s;
        rd_row := row_ready(s) & !relink;
      endif;
    endfor;
  endif;
  if rd & rd_row then
    if c_have[rd_sym] then
      rd_slot := c_next[rd_sym];
    else
      rd_slot := arr_val;
    endif;
    -- a returning link beyond the mirror is kept, and so is one whose bank
    -- is busy
    if !(rd_slot < mirror()) | blk then
      rd := false;
      undefine rd_slot;
    else
      rd_tail := rd_slot = tail[rd_sym];
      rd_link := next_row[rd_slot];
    endif;
  endif;
  if rd & !rd_row then
    rd_slot := c_row[rd_sym];
  endif;
  if relink then
    rd_link := next_row[c_row[rl_sym]];
  endif;
  live_msg := d = dk_live & inq.kind = it_msg;

  -- state-bit stage
  for s : sym_t do
    was_lagging[s] := st[s] = st_lagging;
  endfor;
  rollback := d = dk_live & inq.kind = it_verdict & !inq.good;
  flush := d = dk_live & inq.kind = it_snap & inq.seq + 1 < scan_ptr;
  if d != dk_stall then
    advance();
  endif;
  switch d
  case dk_live:
    accept_item(inq, caught);
    -- a relink left over a frame end keeps the walk from closing at the next
    if inq.kind = it_verdict & inq.good then
      for s : sym_t do
        if st[s] = st_lagging & relink_ok[s] & !(relink & rl_sym = s) then
          c_late[s] := true;
        endif;
      endfor;
    endif;
    inq_valid := false;
    undefine inq;
  case dk_cand:
    decide_cand();
  case dk_scan:
    scan_step();
  case dk_scan_end:
    scan_finish();
  else
  endswitch;

  -- every symbol that the decision does not write must equal its copy read at
  -- the start of the clock and passed through the next-state function. The
  -- unwind of a bad verdict writes one chain a cycle in sfh_spc, so its
  -- pointers are not compared here.
  bulk.stale := d = dk_live & live_kind = it_lost;
  bulk.good := live_good;
  bulk.prov_clear := rollback;
  bulk.flip := d = dk_live & had_gap & !gap_open();
  bulk.scan_end := d = dk_scan_end;
  for s : sym_t do
    if !(wr & wr_sym = s) then
      want := pre[s];
      next_bits(want, bulk);
      read_bits(s, post);
      assert want.st = post.st & want.ver = post.ver & want.prov = post.prov
        "read-ahead copy of the state bits differs from the flops";
      if !rollback then
        assert want.head = post.head & want.tail = post.tail
          "read-ahead copy of the chain pointers differs from the pointer store";
      endif;
    endif;
  endfor;
  cover "a read a stage ahead meets a bad verdict"
    rollback & exists s : sym_t do pre[s].prov endexists;
  cover "a read a stage ahead meets a lost interval"
    LOSSES = 0 | (bulk.stale & exists s : sym_t do pre[s].head != none() endexists);
  cover "a restore rewinds a walk under the finish bound"
    LOSSES = 0 | (flush & exists s : sym_t do due[s] endexists);
  cover "a held live item reads its symbol while another decision runs"
    d != dk_live & d != dk_stall & inq_valid & inq.kind = it_msg;

  -- one-clock waits for the next clock
  raise := d = dk_live & live_kind = it_msg & scan_to > to_before;
  moved := jump;
  t_moved := jump | raise | (d = dk_live & (live_kind = it_snap | live_kind = it_gap))
             | had_gap != gap_open();
  unwound := rollback;

  -- link returning this clock is kept when no row read takes it, and a bad
  -- verdict or a flush drops it
  if lk_valid then
    if arr[lk_sym] & st[lk_sym] = st_lagging & !rollback & !flush then
      c_have[lk_sym] := true;
      c_next[lk_sym] := arr_val;
    endif;
  endif;
  lk_valid := false;
  if rollback then
    for s : sym_t do
      if st[s] = st_lagging & c_read[s] then
        c_have[s] := false;
        undefine c_next[s];
      endif;
    endfor;
  endif;

  -- read stage results, for walks still running
  if !rollback & !flush then
    if relink then
      if st[rl_sym] = st_lagging & was_lagging[rl_sym] then
        lk_valid := true;
        lk_ok := true;
        lk_sym := rl_sym;
        lk_row := c_row[rl_sym];
        lk_val := rd_link;
        c_late[rl_sym] := false;
      endif;
    endif;
    if rd then
      if st[rd_sym] = st_lagging & was_lagging[rd_sym] then
        assert q_count < QMAX "candidate queue overflow";
        queue[q_count].sym := rd_sym;
        queue[q_count].slot := rd_slot;
        if rd_row then
          queue[q_count].kind := ca_row;
          c_have[rd_sym] := false;
          undefine c_next[rd_sym];
          c_read[rd_sym] := true;
          c_row[rd_sym] := rd_slot;
          if !rd_tail then
            lk_valid := true;
            lk_ok := true;
            lk_sym := rd_sym;
            lk_row := rd_slot;
            lk_val := rd_link;
          endif;
        else
          queue[q_count].kind := ca_fin;
          c_fin[rd_sym] := true;
        endif;
        q_count := q_count + 1;
      endif;
    endif;
  endif;

  canonical();
  last_live := d = dk_live & any_closing();
  if d != dk_stall then
    for s : sym_t do
      if due[s] then
        assert due_age[s] < CLOSE_MAX - 1 "caught-up walk not finished within the bound";
        due_age[s] := due_age[s] + 1;
      endif;
    endfor;
  endif;
end;

ruleset blk : boolean do
  rule "clock, live item"
    live_goes() & (!blk | inq.kind = it_msg)
  ==>
  begin
    clock(dk_live, blk);
  end;
endruleset;

rule "clock, candidate"
  !live_goes() & q_count > 0
==>
begin
  clock(dk_cand, false);
end;

rule "clock, scan"
  !live_goes() & q_count = 0 & scan_goes()
==>
begin
  clock(dk_scan, false);
end;

rule "clock, scan ends"
  !live_goes() & q_count = 0 & end_goes()
==>
begin
  clock(dk_scan_end, false);
end;

rule "clock, idle"
  !live_goes() & q_count = 0 & !scan_goes() & !end_goes()
  & (!pipe_empty() | lk_valid | walk_pending() | moved | t_moved | unwound)
==>
begin
  clock(dk_idle, false);
end;

-- the record stream stalls: nothing is decided and the clock is not counted
rule "clock, stall"
  exists s : sym_t do due[s] endexists
==>
begin
  clock(dk_stall, false);
end;

rule "stream finished"
  !inq_valid & !ct_active & !arb_gap_open() & pipe_empty() & !scanning
  & !walk_pending() & arb_expd = MAXSEQ + 1
==>
begin
  for s : sym_t do
    if st[s] != st_stale then
      assert st[s] = st_clean "symbol not clean at the end";
      assert bank[s][ver[s]] = ref_before(s, MAXSEQ + 1)
        "committed bank differs from the in-order reference";
    endif;
  endfor;
end;

-- properties

invariant "clean symbols hold the in-order reference"
  (pipe_empty() & !ct_active & !inq_valid) ->
    forall s : sym_t do
      st[s] = st_clean -> bank[s][ver[s]] = ref_seen(s, expd)
    endforall;

invariant "speculative symbols hold every pending row"
  (pipe_empty() & !ct_active & !inq_valid) ->
    forall s : sym_t do
      st[s] = st_spec -> bank[s][1 - ver[s]] = ref_seen(s, expd)
    endforall;

invariant "a walk under the finish bound is closed"
  forall s : sym_t do
    due[s] -> closing[s]
  endforall;

invariant "provisional only with no real gap"
  forall s : sym_t do
    prov[s] -> !gap_open()
  endforall;

invariant "chains are ordered"
  forall s : sym_t do
    (head[s] != MAXSEQ + 1) -> (tail[s] != MAXSEQ + 1 & head[s] <= tail[s])
  endforall;

-- reachability of the colliding cases

-- covers of the other configuration are met trivially
cover "two gaps open with a speculative symbol"
  NGAP = 1 | (gaps[0].open & gaps[NGAP - 1].open
              & exists s : sym_t do st[s] = st_spec endexists);

cover "stored fill waits for the scan"
  gap_open() & exists s : sym_t do st[s] = st_poisoned endexists;

cover "walk in progress"
  exists s : sym_t do st[s] = st_lagging & built[s] endexists;

cover "live item of a closing symbol held"
  inq_valid & inq.kind = it_msg & closing[inq.sym];

cover "finish step finds the tail moved"
  exists i : 0..QMAX - 1 do
    i < q_count & queue[i].kind = ca_fin & tail[queue[i].sym] != queue[i].slot
  endexists;

cover "row read behind a finish step of its walk"
  q_count = 2 & queue[0].kind = ca_fin & queue[1].kind = ca_row
  & queue[0].sym = queue[1].sym;

cover "relink of a closing walk in flight"
  lk_valid & closing[lk_sym] & c_row[lk_sym] = lk_row & !c_have[lk_sym];

cover "record stream stalls under a closing walk"
  exists s : sym_t do due[s] & closing[s] & q_count = QMAX endexists;

cover "walk closed before its last row below the frame is decided"
  exists s : sym_t do closing[s] & !due[s] endexists;

cover "restoring symbol under scan"
  LOSSES = 0 | (scanning & exists s : sym_t do st[s] = st_restoring endexists);

cover "provisional frame appends to a walking symbol"
  exists s : sym_t do undo_valid[s] & st[s] = st_lagging endexists;

cover "a jump holds a lost marker or a snapshot"
  LOSSES = 0 | (inq_valid & moved & uses_offset());

cover "a jump holds the scan"
  LOSSES = 0 | (moved & scan_can_step());

cover "an unwind holds the next live item"
  unwound & inq_valid;

cover "same-symbol write forwarded to the read stage"
  s1.valid & s2.valid & s1.sym = s2.sym & s2.bank = s1.rbank;
