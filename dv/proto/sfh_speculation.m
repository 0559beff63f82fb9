-- Speculation pipeline of sfh_spc and sfh_fv, one rule firing of "clock" per
-- cycle. A bank holds the sequence number of the last message applied plus
-- one, and every write is checked against the in-order predecessor of its
-- message, so a write that is out of order, repeated or skips a message of
-- its symbol fails at once.

const
  MAXSEQ : 3;
  NSYM : 2;
  NGAP : 2;
  CTMAX : 2;
  -- clocks from a good verdict to the flip of a walk it closed: the rows of
  -- that frame and one finish step per symbol, each of which may wait one
  -- clock behind a live item
  CLOSE_MAX : 2 * (CTMAX + NSYM);

type
  seq_t : 0..MAXSEQ;
  ptr_t : 0..MAXSEQ + 1;
  sym_t : 0..NSYM - 1;
  bank_t : 0..1;
  gap_id : 0..NGAP - 1;

  sym_state : enum { st_clean, st_spec, st_poisoned, st_lagging,
                     st_restoring, st_stale };
  item_kind : enum { it_msg, it_verdict, it_gap, it_lost, it_snap };
  msg_class : enum { cl_prov, cl_post, cl_fill };
  path_t : enum { pa_prov, pa_post, pa_fill, pa_scan, pa_walk, pa_snap };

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
  walk_ptr : array [sym_t] of ptr_t;
  closing : array [sym_t] of boolean;
  close_age : array [sym_t] of 0..CLOSE_MAX;
  fin_pend : array [sym_t] of boolean;
  fin_slot : array [sym_t] of ptr_t;
  last_live : boolean;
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
  walk_ptr[s] := none();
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
  if st[s] = st_lagging & walk_ptr[s] = none() then
    walk_ptr[s] := n;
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

procedure end_closing(s : sym_t);
begin
  closing[s] := false;
  undefine close_age[s];
end;

procedure end_finish(s : sym_t);
begin
  fin_pend[s] := false;
  undefine fin_slot[s];
end;

procedure make_stale(s : sym_t);
begin
  clear_chain(s);
  st[s] := st_stale;
  built[s] := false;
  end_closing(s);
  end_finish(s);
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

procedure accept_item(m : in_item);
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
        -- a walk that has read every row below the frame closes: live items
        -- wait until it has flipped
        if st[s] = st_lagging
           & (walk_ptr[s] = none() | walk_ptr[s] >= ct_first) then
          closing[s] := true;
          close_age[s] := 0;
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
          if walk_ptr[s] != none() & walk_ptr[s] >= ct_first then
            walk_ptr[s] := none();
          endif;
          -- a walk left with nothing to replay completes here
          if st[s] = st_lagging & walk_ptr[s] = none() then
            if built[s] then
              ver[s] := 1 - ver[s];
            endif;
            st[s] := st_clean;
            built[s] := false;
            clear_chain(s);
            end_closing(s);
            end_finish(s);
          endif;
        endif;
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
    -- logged rows above the snapshot point may lie below the scan pointer
    if m.seq + 1 < scan_ptr then
      scan_ptr := m.seq + 1;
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
        if walk_ptr[s] = n then
          walk_ptr[s] := next_row[n];
        endif;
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
        walk_ptr[s] := head[s];
        built[s] := false;
      endif;
    endif;
  endfor;
  scan_ptr := expd;
  scan_to := expd;
end;

procedure walk_step(s : sym_t);
var n : seq_t;
var b : bank_t;
begin
  n := walk_ptr[s];
  b := 1 - ver[s];
  if built[s] then
    issue(s, b, b, n, pa_walk, n + 1, true);
  else
    issue(s, ver[s], b, n, pa_walk, n + 1, true);
  endif;
  built[s] := true;
  walk_ptr[s] := next_row[n];
end;

-- finish step at the state-bit stage: it flips only if the tail is still the
-- row it was sent for
procedure walk_finish(s : sym_t);
begin
  if st[s] = st_lagging & tail[s] = fin_slot[s] then
    assert walk_ptr[s] = none() "finish step flips with a row unread";
    assert built[s] "walk finishes without a row replayed";
    ver[s] := 1 - ver[s];
    st[s] := st_clean;
    built[s] := false;
    clear_chain(s);
    end_closing(s);
  endif;
  end_finish(s);
end;

function walk_at_tail(s : sym_t) : boolean;
begin
  return st[s] = st_lagging & walk_ptr[s] = none();
end;

function walk_ready(s : sym_t) : boolean;
begin
  return st[s] = st_lagging & walk_ptr[s] != none()
         & !(ct_active & walk_ptr[s] >= ct_first);
end;

-- a closing walk has a row or a finish step to decide, or a finish to send
function closing_ready() : boolean;
begin
  return exists s : sym_t do
    closing[s] & ((walk_ready(s) & !fin_pend[s]) | fin_pend[s] | walk_at_tail(s))
  endexists;
end;

-- the live item waits: its symbol is closing, or it follows a live item
-- while a closing walk has work
function live_waits() : boolean;
begin
  return (inq.kind = it_msg & closing[inq.sym])
         | (last_live & closing_ready());
end;

function live_goes() : boolean;
begin
  return inq_valid & !live_waits();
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
    walk_ptr[s] := MAXSEQ + 1;
    closing[s] := false;
    undefine close_age[s];
    fin_pend[s] := false;
    undefine fin_slot[s];
    undo_valid[s] := false;
    undefine undo_tail[s];
    bank[s][0] := 0;
    bank[s][1] := 0;
  endfor;
  last_live := false;
  expd := 0;
  scan_ptr := 0;
  scan_to := 0;
  scanning := false;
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
    !inq_valid & !ct_active & arb_gaps[g].open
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
    !inq_valid & !ct_active & st[s] = st_stale & n < arb_expd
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

-- clock: live items first, then scan, then walks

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
  last_live := false;
  for s : sym_t do
    if closing[s] then
      assert close_age[s] < CLOSE_MAX "closing walk not finished within the bound";
      close_age[s] := close_age[s] + 1;
    endif;
  endfor;
end;

rule "clock, live item"
  live_goes()
==>
begin
  advance();
  accept_item(inq);
  inq_valid := false;
  undefine inq;
  canonical();
  last_live := any_closing();
end;

rule "clock, scan"
  !live_goes() & !closing_ready() & (scanning | gap_open()) & scan_ptr < scan_limit()
  & !(ct_active & scan_ptr >= ct_first)
==>
begin
  advance();
  scan_step();
  canonical();
end;

rule "clock, scan ends"
  !live_goes() & !closing_ready() & scanning & !gap_open() & scan_ptr >= scan_to & !ct_active
==>
begin
  advance();
  scan_finish();
  canonical();
end;

ruleset s : sym_t do
  rule "clock, walk"
    !live_goes() & !closing_ready() & walk_ready(s) & !fin_pend[s] & !scanning
  ==>
  begin
    advance();
    walk_step(s);
    canonical();
  end;

  rule "walk sends its finish step"
    walk_at_tail(s) & !fin_pend[s]
  ==>
  begin
    fin_pend[s] := true;
    fin_slot[s] := tail[s];
  end;

  rule "clock, finish step"
    !live_goes() & fin_pend[s] & (closing[s] | !closing_ready())
  ==>
  begin
    advance();
    walk_finish(s);
    canonical();
  end;

  -- a closing walk reads ahead of the scan and the other walks
  rule "clock, closing walk"
    !live_goes() & closing[s] & walk_ready(s) & !fin_pend[s]
  ==>
  begin
    advance();
    walk_step(s);
    canonical();
  end;
endruleset;

rule "clock, idle"
  !inq_valid & !closing_ready() & !pipe_empty()
==>
begin
  advance();
  canonical();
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

invariant "provisional only with no real gap"
  forall s : sym_t do
    prov[s] -> !gap_open()
  endforall;

invariant "chains are ordered"
  forall s : sym_t do
    (head[s] != MAXSEQ + 1) -> (tail[s] != MAXSEQ + 1 & head[s] <= tail[s])
  endforall;

-- reachability of the colliding cases

cover "two gaps open with a speculative symbol"
  gaps[0].open & gaps[1].open
  & exists s : sym_t do st[s] = st_spec endexists;

cover "stored fill waits for the scan"
  gap_open() & exists s : sym_t do st[s] = st_poisoned endexists;

cover "walk in progress"
  exists s : sym_t do st[s] = st_lagging & built[s] endexists;

cover "live item of a closing symbol held"
  inq_valid & inq.kind = it_msg & closing[inq.sym];

cover "finish step finds the tail moved"
  exists s : sym_t do fin_pend[s] & st[s] = st_lagging & tail[s] != fin_slot[s] endexists;

cover "restoring symbol under scan"
  scanning & exists s : sym_t do st[s] = st_restoring endexists;

cover "provisional frame appends to a walking symbol"
  exists s : sym_t do undo_valid[s] & st[s] = st_lagging endexists;

cover "same-symbol write forwarded to the read stage"
  s1.valid & s2.valid & s1.sym = s2.sym & s2.bank = s1.rbank;
