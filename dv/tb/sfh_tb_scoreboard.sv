`timescale 1ps / 1ps

module sfh_tb_scoreboard (
    input logic            clk,
    input longint unsigned cycle,
    input logic            active,

    input logic [127:0] rec_tdata,
    input logic         rec_tvalid,
    input logic         rec_tready,

    input logic [63:0] hdg_tdata,
    input logic        hdg_tvalid,

    input logic [159:0] gap_tdata,
    input logic         gap_tvalid,
    input logic         gap_tready
);
  import sfh_dpi_pkg::*;
  import "DPI-C" function int unsigned sfh_dpi_window_losses();
  `include "sfh_params.vh"
  `include "sfh_regs.vh"

  // a symbol state change in the speculation controller reaches the record port up to this many cycles
  // later (2 + 18 + 3 in the latency budget), while the hedge gate sees it at once
  localparam int unsigned OUT_SKEW = 24;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef enum int {
    ST_FINAL,
    ST_PROV,
    ST_SPEC,
    ST_SOFT,
    ST_REPLAY
  } status_e;

  typedef struct {
    int unsigned     kind;
    int unsigned     symbol;
    longint unsigned value;
    status_e         status;
    longint unsigned cycle;
  } entry_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     symbol;
    longint unsigned value;
    bit              up;
  } hedge_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    longint unsigned opened;
    longint unsigned last_accept;
    longint unsigned stall;
    int unsigned     attempt;
    int unsigned     timeout;
    bit              valid;
  } gap_t;

  typedef struct {
    int              all_symbols;
    int unsigned     symbol;
    longint unsigned open;
    longint unsigned close;
  } window_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    longint unsigned opened;
    longint unsigned closed;
    longint unsigned stall;
    bit              lost;
  } closed_gap_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned first;
    longint unsigned count;
    int unsigned     attempt;
    int unsigned     entry;
  } request_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned first;
    longint unsigned length;
  } lost_t;

  // a committed value of a symbol, ordered by the LOST or SESSION records before it and then by sequence
  typedef struct {
    int unsigned     epoch;
    longint unsigned seq;
    longint unsigned value;
  } point_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     epoch;
    int unsigned     symbol;
    longint unsigned seq;
  } flip_t;

  typedef struct {
    int              line;
    longint unsigned session;
    longint unsigned first;
    longint unsigned count;
    int              verdict;
    bit              snapshot;
    longint unsigned first_beat;
    longint unsigned last_beat;
  } frame_t;

  // test knobs, set by the top
  bit                      exact_hedges;
  int unsigned             symbols;
  int unsigned             req_timeout;
  int unsigned             retry_limit;

  // results
  int unsigned             errors;
  string                   first_error;
  longint unsigned         first_error_cycle;

  entry_t                  entries            [longint unsigned];
  longint unsigned         prov_list          [           $];
  longint unsigned         committed_list     [           $];
  longint unsigned         spec_list          [           $];
  longint unsigned         replay_pending     [int unsigned]     [ $];
  longint unsigned         check_queue        [           $];
  longint unsigned         last_final_seq     [int unsigned];
  longint unsigned         verdict_first;
  int unsigned             correction_expect  [           $];
  int unsigned             correction_seen    [int unsigned];
  longint unsigned         corrections_at;

  hedge_t                  hedges             [           $];
  hedge_t                  predicted          [int unsigned]     [ $];
  hedge_t                  observed           [int unsigned]     [ $];
  hedge_t                  last_hedge         [int unsigned];
  window_t                 windows            [           $];
  longint unsigned         stale_since        [int unsigned];
  longint unsigned         all_stale_since;
  longint unsigned         first_replay       [int unsigned];
  longint unsigned         last_commit_cycle;

  gap_t                    gaps               [SFH_NUM_GAPS];
  longint unsigned         gap_window_open;
  longint unsigned         valid_run_start;
  bit                      hold_valid;
  logic            [127:0] hold_data;
  bit                      gap_hold_valid;
  logic            [159:0] gap_hold_data;

  frame_t                  frames             [           $];
  frame_t                  bad_frames         [           $];
  longint unsigned         frame_end_mask     [longint unsigned];
  bit                      trace;

  // counts of what was seen, for the register comparison
  int unsigned             kind_count         [          16];
  int unsigned             n_records;
  int unsigned             n_hedges;
  int unsigned             n_requests;
  int unsigned             n_retries;
  int unsigned             line_verdicts      [           3]     [16];
  int unsigned             line_messages      [           3];
  int unsigned             line_unknown_type  [           3];
  int unsigned             line_unknown_loc   [           3];

  // measurements
  longint unsigned         record_cycle       [longint unsigned];
  longint unsigned         replay_first_cycle;
  longint unsigned         replay_last_cycle;
  int unsigned             replay_records;
  int unsigned             first_replay_count;
  longint unsigned         commit_cycles      [           $];
  longint unsigned         request_first;
  longint unsigned         request_count;
  longint unsigned         request_cycle;
  request_t                request_log        [           $];
  closed_gap_t             closed_gaps        [           $];
  int unsigned             max_open_gaps;
  longint unsigned         commit_seqs        [           $];
  longint unsigned         session_cycle;
  int unsigned             msgs_after_session;

  // restores: the last one per symbol, and gate windows that a test keeps shut after a restore
  longint unsigned         restore_seq        [int unsigned];
  longint unsigned         restore_value      [int unsigned];
  bit                      restore_fv_valid   [int unsigned];
  longint unsigned         restore_cycles     [$];
  lost_t                   lost_log           [$];
  int unsigned             window_losses;
  longint unsigned         shut_until         [int unsigned];
  longint unsigned         shut_from          [int unsigned];

  // committed values and flips for the hedge value check, kept across session changes
  point_t                  value_points       [int unsigned]     [ $];
  flip_t                   flips              [$];
  longint unsigned         epoch_end          [$];

  // committed output, kept across session changes for the comparison of builds
  string                   session_events     [$];
  string                   committed_dump     [$];
  int unsigned             session_index;

  function automatic void fail(input string msg);
    errors++;
    if (errors == 1) begin
      first_error = msg;
      first_error_cycle = cycle;
    end
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void clear();
    errors = 0;
    first_error = "";
    entries.delete();
    prov_list.delete();
    committed_list.delete();
    spec_list.delete();
    replay_pending.delete();
    check_queue.delete();
    last_final_seq.delete();
    correction_expect.delete();
    correction_seen.delete();
    hedges.delete();
    predicted.delete();
    observed.delete();
    last_hedge.delete();
    windows.delete();
    stale_since.delete();
    all_stale_since = NEVER;
    first_replay.delete();
    last_commit_cycle = 0;
    foreach (gaps[g]) gaps[g].valid = 1'b0;
    gap_window_open = NEVER;
    frames.delete();
    bad_frames.delete();
    frame_end_mask.delete();
    foreach (kind_count[k]) kind_count[k] = 0;
    n_records  = 0;
    n_hedges   = 0;
    n_requests = 0;
    n_retries  = 0;
    foreach (line_verdicts[l, c]) line_verdicts[l][c] = 0;
    foreach (line_messages[l]) begin
      line_messages[l] = 0;
      line_unknown_type[l] = 0;
      line_unknown_loc[l] = 0;
    end
    record_cycle.delete();
    replay_first_cycle = 0;
    replay_last_cycle = 0;
    replay_records = 0;
    first_replay_count = 0;
    commit_cycles.delete();
    request_first = 0;
    request_count = 0;
    request_cycle = 0;
    request_log.delete();
    closed_gaps.delete();
    max_open_gaps = 0;
    commit_seqs.delete();
    session_cycle = 0;
    msgs_after_session = 0;
    restore_seq.delete();
    restore_value.delete();
    restore_fv_valid.delete();
    restore_cycles.delete();
    lost_log.delete();
    window_losses = 0;
    shut_until.delete();
    shut_from.delete();
    session_events.delete();
    committed_dump.delete();
    session_index = 0;
    value_points.delete();
    flips.delete();
    epoch_end.delete();
  endfunction

  initial begin
    trace = $test$plusargs("trace");
    exact_hedges = 1'b0;
    symbols = 1;
    req_timeout = 20000;
    retry_limit = 2;
    hold_valid = 1'b0;
    gap_hold_valid = 1'b0;
    valid_run_start = 0;
    clear();
  end

  function automatic longint unsigned skew_bound();
    return valid_run_start > OUT_SKEW ? valid_run_start - OUT_SKEW : 0;
  endfunction

  // frames offered at the ports
  // header_first and header_count are parsed by the testbench, because a bad frame is not decoded
  function automatic void frame_seen(
      input int line, input int verdict, input longint unsigned first_beat,
      input longint unsigned last_beat, input longint unsigned header_first,
      input longint unsigned header_count);
    frame_t f;
    longint unsigned session, first;
    int count, n_msgs, unknown_type, unknown_loc, snapshot;
    sfh_dpi_frame_info(line, session, first, count, n_msgs, unknown_type, unknown_loc, snapshot);
    f.line = line;
    f.session = session;
    f.first = first;
    f.count = count;
    f.verdict = verdict;
    f.snapshot = snapshot != 0;
    f.first_beat = first_beat;
    f.last_beat = last_beat;
    frames.push_back(f);
    if (verdict >= 0 && verdict < 16) line_verdicts[line][verdict]++;
    if (verdict == 0) begin
      line_messages[line] += n_msgs;
      line_unknown_type[line] += unknown_type;
      line_unknown_loc[line] += unknown_loc;
      if (snapshot == 0 && count > 0) frame_end_mask[first+count] |= 1;
    end else begin
      f.first = header_first;
      f.count = header_count;
      bad_frames.push_back(f);
    end
    if (trace)
      $display(
          "[%0d] frame line %0d first %0d count %0d verdict %0d",
          cycle,
          line,
          verdict == 0 ? first : header_first,
          verdict == 0 ? longint'(count) : header_count,
          verdict
      );
  endfunction

  // model comparison of one final message record
  function automatic bit check_now(input longint unsigned seq);
    int rc, has_record, symbol;
    longint unsigned value;
    entry_t e;
    rc = sfh_dpi_expect(seq, has_record, symbol, value);
    if (rc == SFH_M_PENDING) return 1'b0;
    if (!entries.exists(seq)) return 1'b1;
    e = entries[seq];
    if (rc != SFH_M_OK) fail($sformatf("model cannot place seq %0d (code %0d)", seq, rc));
    else if (!has_record)
      fail($sformatf(
           "seq %0d has a final record (kind %0d sym %0d) but the model expects none",
           seq,
           e.kind,
           e.symbol
           ));
    else if (symbol != e.symbol || value != e.value)
      fail($sformatf(
           "seq %0d expected sym %0d value %h, seen sym %0d value %h (kind %0d)",
           seq,
           symbol,
           value,
           e.symbol,
           e.value,
           e.kind
           ));
    return 1'b1;
  endfunction

  function automatic void run_checks();
    longint unsigned keep[$];
    foreach (check_queue[i]) if (!check_now(check_queue[i])) keep.push_back(check_queue[i]);
    check_queue = keep;
  endfunction

  function automatic void finalize(input longint unsigned seq);
    entry_t e = entries[seq];
    int up;
    hedge_t h;
    entries[seq].status = ST_FINAL;
    if (last_final_seq.exists(e.symbol) && seq <= last_final_seq[e.symbol])
      fail($sformatf(
           "sym %0d commits seq %0d after seq %0d", e.symbol, seq, last_final_seq[e.symbol]));
    last_final_seq[e.symbol] = seq;
    check_queue.push_back(seq);
    run_checks();
    if (exact_hedges && sfh_dpi_hedge(e.symbol, e.value, up) != 0) begin
      h.cycle = cycle;
      h.symbol = e.symbol;
      h.value = e.value;
      h.up = up[0];
      predicted[e.symbol].push_back(h);
      match_hedges(e.symbol);
    end
  endfunction

  function automatic void match_hedges(input int unsigned symbol);
    while (predicted.exists(
        symbol
    ) && observed.exists(
        symbol
    ) && predicted[symbol].size() > 0 && observed[symbol].size() > 0) begin
      hedge_t p = predicted[symbol].pop_front();
      hedge_t o = observed[symbol].pop_front();
      if (p.value != o.value || p.up != o.up)
        fail($sformatf(
             "hedge sym %0d expected value %h up %0d, seen value %h up %0d",
             symbol,
             p.value,
             p.up,
             o.value,
             o.up
             ));
    end
  endfunction

  // final message record of a sequence number, a speculative one made final by a COMMIT included
  function automatic bit final_record(input longint unsigned seq, output int unsigned symbol,
                                      output longint unsigned value);
    symbol = 0;
    value  = 0;
    if (!entries.exists(seq) || !(entries[seq].status inside {ST_FINAL, ST_SOFT})) return 1'b0;
    symbol = entries[seq].symbol;
    value  = entries[seq].value;
    return 1'b1;
  endfunction

  // message records, kinds 0 to 3
  function automatic void message_record(input int unsigned kind, input int unsigned symbol,
                                         input longint unsigned seq, input longint unsigned value);
    entry_t e;
    if (correction_expect.size() > 0) begin
      fail($sformatf(
           "missing CORRECTION for sym %0d after the bad verdict at %0d",
           correction_expect[0],
           verdict_first
           ));
      correction_expect.delete();
    end
    if (entries.exists(seq)) begin
      case (entries[seq].status)
        ST_FINAL:
        fail($sformatf(
             "seq %0d commits twice (kind %0d after kind %0d)", seq, kind, entries[seq].kind));
        ST_PROV:
        fail($sformatf("seq %0d has a record while its provisional record waits for a verdict", seq
             ));
        ST_REPLAY: fail($sformatf("seq %0d replayed twice before its SYM_COMMIT", seq));
        default: ;
      endcase
      if (entries[seq].symbol != symbol)
        fail($sformatf("seq %0d changes symbol from %0d to %0d", seq, entries[seq].symbol, symbol));
    end
`ifdef SFH_NO_SPEC
    if (kind == SFH_RK_MSG_SPECULATIVE || kind == SFH_RK_MSG_REPLAY)
      fail($sformatf("record kind %0d for seq %0d in a build without speculation", kind, seq));
`endif
    if (shut_from.exists(symbol) && shut_until.exists(symbol) && seq == shut_until[symbol])
      end_shut(symbol, skew_bound());
    if (!record_cycle.exists(seq)) record_cycle[seq] = cycle;
    e.kind   = kind;
    e.symbol = symbol;
    e.value  = value;
    e.cycle  = cycle;
    case (kind)
      SFH_RK_MSG_COMMITTED: begin
        e.status = ST_FINAL;
        entries[seq] = e;
        committed_list.push_back(seq);
        finalize(seq);
      end
      SFH_RK_MSG_PROVISIONAL: begin
        e.status = ST_PROV;
        entries[seq] = e;
        prov_list.push_back(seq);
      end
      SFH_RK_MSG_SPECULATIVE: begin
        e.status = ST_SPEC;
        entries[seq] = e;
        spec_list.push_back(seq);
        if (gap_window_open == NEVER)
          fail($sformatf("SPECULATIVE record for seq %0d with no gap request seen", seq));
      end
      default: begin
        e.status = ST_REPLAY;
        entries[seq] = e;
        replay_pending[symbol].push_back(seq);
        if (!first_replay.exists(symbol)) begin
          first_replay[symbol] = cycle;
          first_replay_count++;
        end
        if (replay_records == 0) replay_first_cycle = cycle;
        replay_last_cycle = cycle;
        replay_records++;
      end
    endcase
  endfunction

  function automatic void verdict_record(input longint unsigned seq, input longint unsigned value);
    int unsigned count = value[15:0];
    bit good = value[47];
    longint unsigned mask;
    bit listed[int unsigned];
    if (correction_expect.size() > 0) begin
      fail($sformatf("missing CORRECTION for sym %0d before the next VERDICT", correction_expect[0]
           ));
      correction_expect.delete();
    end
    if (count == 0) fail($sformatf("VERDICT at %0d with no kept message", seq));
    mask = frame_end_mask.exists(seq + count) ? frame_end_mask[seq+count] : 0;
    if (good && !mask[0])
      fail($sformatf("good VERDICT %0d+%0d matches no good frame offered", seq, count));
    if (!good) begin
      bit found = 1'b0;
      foreach (bad_frames[i])
      if (bad_frames[i].line != 2 && bad_frames[i].first <= seq && seq < bad_frames[i].first + bad_frames[i].count)
        found = 1'b1;
      if (!found) fail($sformatf("bad VERDICT %0d+%0d matches no bad frame offered", seq, count));
    end
    verdict_first = seq;
    foreach (committed_list[i])
    if (committed_list[i] >= seq && committed_list[i] < seq + count)
      fail($sformatf(
           "COMMITTED record for seq %0d inside the cut-through frame of VERDICT %0d+%0d",
           committed_list[i],
           seq,
           count
           ));
    committed_list.delete();
    foreach (prov_list[i]) begin
      longint unsigned s = prov_list[i];
      if (s < seq || s >= seq + count)
        fail($sformatf("PROVISIONAL seq %0d outside its VERDICT %0d+%0d", s, seq, count));
      if (good) finalize(s);
      else begin
        if (!listed.exists(entries[s].symbol)) begin
          listed[entries[s].symbol] = 1'b1;
          correction_expect.push_back(entries[s].symbol);
        end
        entries.delete(s);
        record_cycle.delete(s);
      end
    end
    prov_list.delete();
    correction_seen.delete();
    corrections_at = seq;
  endfunction

  function automatic void correction_record(input int unsigned symbol, input longint unsigned seq,
                                            input longint unsigned value);
    sfh_state_t st;
    int stale;
    longint unsigned reached;
    int rc;
    if (correction_seen.exists(symbol)) fail($sformatf("second CORRECTION for sym %0d", symbol));
    correction_seen[symbol] = 1;
    if (correction_expect.size() > 0 && correction_expect[0] == symbol)
      void'(correction_expect.pop_front());
    else
      foreach (correction_expect[i])
      if (correction_expect[i] == symbol)
        fail($sformatf("CORRECTION for sym %0d out of the order of first messages", symbol));
    rc = sfh_dpi_advance(corrections_at, reached);
    if (rc != SFH_M_OK || reached != corrections_at) begin
      fail($sformatf(
           "model cannot reach %0d for the CORRECTION of sym %0d (code %0d, at %0d)",
           corrections_at,
           symbol,
           rc,
           reached
           ));
      return;
    end
    sfh_dpi_symbol(symbol, st, stale);
    if (!st[SFH_SST_FV_VALID_BIT]) st[SFH_SST_FV_LSB+:SFH_FV_W] = value;
    if (value != st[SFH_SST_FV_LSB+:SFH_FV_W] || seq != st[SFH_SST_APPLIED_LSB+:SFH_SEQ_W])
      fail($sformatf(
           "CORRECTION sym %0d expected value %h seq %0d, seen value %h seq %0d",
           symbol,
           st[SFH_SST_FV_LSB+:SFH_FV_W],
           st[SFH_SST_APPLIED_LSB+:SFH_SEQ_W],
           value,
           seq
           ));
  endfunction

  function automatic void commit_record(input longint unsigned seq);
    longint unsigned bound = skew_bound();
    longint unsigned flipped[int unsigned];
    foreach (spec_list[i]) begin
      longint unsigned s = spec_list[i];
      if (!entries.exists(s) || entries[s].status != ST_SPEC) continue;
      if (s >= seq) fail($sformatf("COMMIT at %0d leaves SPECULATIVE seq %0d beyond it", seq, s));
      entries[s].status = ST_SOFT;
      if (!flipped.exists(entries[s].symbol) || flipped[entries[s].symbol] < s)
        flipped[entries[s].symbol] = s;
    end
    foreach (flipped[y]) begin
      flip_t f;
      f.cycle = cycle;
      f.epoch = epoch_end.size();
      f.symbol = y;
      f.seq = flipped[y];
      flips.push_back(f);
    end
    spec_list.delete();
    commit_cycles.push_back(cycle);
    commit_seqs.push_back(seq);
    last_commit_cycle = cycle;

    // A gap that starts at or above the COMMIT sequence opened after the flip. Its request can be
    // seen ahead of the COMMIT record while the record stream is stalled, so it stays open.
    close_gaps(0, 0, 0, bound, seq);
  endfunction

  // the symbol's state is still the one its last RESTORE set at seq
  function automatic bit restored_at(input int unsigned symbol, input longint unsigned seq);
    if (!restore_seq.exists(symbol) || restore_seq[symbol] != seq) return 1'b0;
    return !last_final_seq.exists(symbol) || last_final_seq[symbol] < seq;
  endfunction

  function automatic void sym_commit_record(input int unsigned symbol, input longint unsigned seq,
                                            input longint unsigned value);
    longint unsigned open;
    window_t w;
    if (replay_pending.exists(symbol)) begin
      foreach (replay_pending[symbol][i]) finalize(replay_pending[symbol][i]);
      replay_pending.delete(symbol);
    end
    if (restored_at(symbol, seq)) begin
      if (restore_fv_valid[symbol] && restore_value[symbol] != value)
        fail($sformatf(
             "SYM_COMMIT sym %0d value %h at its restore point %0d, RESTORE carried %h",
             symbol,
             value,
             seq,
             restore_value[symbol]
             ));
    end else if (!last_final_seq.exists(symbol) || last_final_seq[symbol] != seq)
      fail($sformatf(
           "SYM_COMMIT sym %0d at %0d, last committed record of the symbol at %0d",
           symbol,
           seq,
           last_final_seq.exists(
               symbol
           ) ? last_final_seq[symbol] : 0
           ));
    else if (entries.exists(seq) && entries[seq].value != value)
      fail($sformatf(
           "SYM_COMMIT sym %0d value %h, its record at %0d carries %h",
           symbol,
           value,
           seq,
           entries[seq].value
           ));
    open = first_replay.exists(symbol) ? first_replay[symbol] : cycle;
    if (last_commit_cycle != 0 && last_commit_cycle < open) open = last_commit_cycle;
    w.all_symbols = 0;
    w.symbol = symbol;
    w.open = open;
    w.close = skew_bound();
    windows.push_back(w);
    first_replay.delete(symbol);
  endfunction

  // every sequence number of the gap came in a good frame of the session after its first request
  function automatic bit delivered(input int unsigned g);
    longint unsigned session, start;
    longint unsigned next = gaps[g].first;
    bit moved = 1'b1;
    if (!sfh_dpi_session_started(session, start)) return 1'b0;
    while (moved && next < gaps[g].first + gaps[g].count) begin
      moved = 1'b0;
      foreach (frames[i])
      if (frames[i].verdict == 0 && !frames[i].snapshot && frames[i].session == session &&
          frames[i].first_beat >= gaps[g].opened && frames[i].first <= next &&
          frames[i].first + frames[i].count > next) begin
        next = frames[i].first + frames[i].count;
        moved = 1'b1;
      end
    end
    return next >= gaps[g].first + gaps[g].count;
  endfunction

  function automatic void close_gaps(input bit by_range, input longint unsigned first,
                                     input longint unsigned length, input longint unsigned bound,
                                     input longint unsigned below = NEVER);
    window_t w;
    bit any = 1'b0;
    foreach (gaps[g]) begin
      if (!gaps[g].valid) continue;
      if (by_range && (gaps[g].first + gaps[g].count <= first || first + length <= gaps[g].first))
        continue;
      if (gaps[g].first >= below) continue;
      gaps[g].valid = 1'b0;
      begin
        closed_gap_t c;
        c.first = gaps[g].first;
        c.count = gaps[g].count;
        c.opened = gaps[g].opened;
        c.closed = cycle;
        c.stall = gaps[g].stall;
        c.lost = by_range;
        closed_gaps.push_back(c);
      end
    end

    // A gap filled while a later gap was open closes with no record, because only the last gap to
    // close sends a COMMIT. It is dropped here when that later gap is lost. Its life is not
    // measured, since the record that closed it is not known.
    if (by_range)
      foreach (gaps[g]) if (gaps[g].valid && delivered(g)) gaps[g].valid = 1'b0;
    foreach (gaps[g]) any |= gaps[g].valid;

    // gaps left open by a COMMIT start a new window at their first request
    if (any && below != NEVER && gap_window_open != NEVER) begin
      w.all_symbols = 1;
      w.symbol = 0;
      w.open = gap_window_open;
      w.close = bound;
      windows.push_back(w);
      gap_window_open = NEVER;
      foreach (gaps[g])
      if (gaps[g].valid && gaps[g].opened < gap_window_open) gap_window_open = gaps[g].opened;
    end
    if (!any && gap_window_open != NEVER) begin
      w.all_symbols = 1;
      w.symbol = 0;
      w.open = gap_window_open;
      w.close = bound;
      windows.push_back(w);
      gap_window_open = NEVER;
    end
  endfunction

  // every symbol turns stale, so no speculative record that is not final yet ever commits
  function automatic void lost_record(input longint unsigned first, input longint unsigned length);
    int unsigned window_before = sfh_dpi_window_losses();
    int rc = sfh_dpi_lost(first, length);
    lost_t l;
    epoch_end.push_back(cycle);
    l.cycle = cycle;
    l.first = first;
    l.length = length;
    lost_log.push_back(l);
    if (rc != SFH_M_OK)
      fail($sformatf("LOST %0d+%0d refused by the model (code %0d)", first, length, rc));

    // the window limit takes the oldest open gap, and a requested gap below it may consist of
    // dropped frames that the model saw offered
    if (rc == SFH_M_OK && sfh_dpi_window_losses() != window_before) begin
      window_losses++;
      foreach (gaps[g])
      if (gaps[g].valid && gaps[g].first + gaps[g].count <= first && !delivered(g))
        fail($sformatf(
             "LOST %0d+%0d taken by the window limit while gap %0d+%0d below it is open",
             first,
             length,
             gaps[g].first,
             gaps[g].count
             ));
    end
    foreach (spec_list[i]) begin
      longint unsigned s = spec_list[i];
      if (!entries.exists(s) || entries[s].status != ST_SPEC) continue;
      if (s >= first && s < first + length)
        fail($sformatf("SPECULATIVE seq %0d inside the LOST interval", s));
      entries.delete(s);
      record_cycle.delete(s);
    end
    spec_list.delete();
    foreach (gaps[g])
    if (gaps[g].valid && gaps[g].first < first + length && first < gaps[g].first + gaps[g].count) begin
      longint unsigned limit = gaps[g].opened + longint'(gaps[g].timeout) * (retry_limit + 1) + 64 + gaps[g].stall;
      if (skew_bound() > limit)
        fail($sformatf(
             "gap %0d+%0d lost after cycle %0d, limit %0d",
             gaps[g].first,
             gaps[g].count,
             skew_bound(),
             limit
             ));
    end
    close_gaps(1, first, length, skew_bound());
    all_stale_since = cycle;
    stale_since.delete();
    end_all_shut();
    session_events.push_back($sformatf("%0d lost %0d %0d", session_index, first, length));
    run_checks();
  endfunction

  function automatic void end_shut(input int unsigned symbol, input longint unsigned close);
    window_t w;
    w.all_symbols = 0;
    w.symbol = symbol;
    w.open = shut_from[symbol];
    w.close = close;
    windows.push_back(w);
    shut_from.delete(symbol);
    shut_until.delete(symbol);
  endfunction

  // every shut window of a restoring symbol ends where every symbol turns stale
  function automatic void end_all_shut();
    int unsigned open[$];
    foreach (shut_from[y]) open.push_back(y);
    foreach (open[i]) end_shut(open[i], cycle);
  endfunction

  function automatic void restore_record(input int unsigned symbol, input longint unsigned n,
                                         input longint unsigned value);
    longint unsigned expect_value;
    int fv_valid;
    int rc = sfh_dpi_restore(symbol, n, expect_value, fv_valid);
    window_t w;
    if (rc != SFH_M_OK)
      fail($sformatf("RESTORE sym %0d at %0d refused by the model (code %0d)", symbol, n, rc));
    else if (fv_valid && expect_value != value)
      fail($sformatf("RESTORE sym %0d expected value %h, seen %h", symbol, expect_value, value));
    w.all_symbols = 0;
    w.symbol = symbol;
    w.open = stale_since.exists(symbol) ? stale_since[symbol] : all_stale_since;
    w.close = skew_bound();
    if (w.open != NEVER) windows.push_back(w);
    stale_since[symbol] = NEVER;
    restore_seq[symbol] = n;
    restore_value[symbol] = value;
    restore_fv_valid[symbol] = fv_valid != 0;
    if (rc == SFH_M_OK) add_point(symbol, epoch_end.size(), n, value);
    restore_cycles.push_back(cycle);
    session_events.push_back($sformatf("%0d restore %0d %0d %h", session_index, symbol, n, value));
    if (shut_until.exists(symbol) && !shut_from.exists(symbol)) begin
      if (shut_until[symbol] > n) shut_from[symbol] = cycle;
      else shut_until.delete(symbol);
    end
  endfunction

  // the old session's records are checked as far as the model can place them, then set aside,
  // because the new session reuses sequence numbers
  function automatic void retire_session();
    run_checks();
    foreach (check_queue[i])
    fail($sformatf(
         "seq %0d committed before the session change but the model never learned what precedes it",
         check_queue[i]
         ));
    if (prov_list.size() > 0)
      fail($sformatf("%0d PROVISIONAL records wait for a VERDICT at the session change",
                     prov_list.size()));
    foreach (replay_pending[y])
    fail($sformatf("REPLAY records of sym %0d wait for a SYM_COMMIT at the session change", y));
    dump_committed();
    collect_points();
    check_queue.delete();
    prov_list.delete();
    replay_pending.delete();
    spec_list.delete();
    committed_list.delete();
    entries.delete();
    record_cycle.delete();
    last_final_seq.delete();
    first_replay.delete();
  endfunction

  function automatic void record(input logic [127:0] data);
    int unsigned kind = data[SFH_REC_KIND_LSB+:SFH_RK_W];
    int unsigned symbol = data[SFH_REC_SYM_LSB+:SFH_SYM_W];
    longint unsigned seq = data[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
    longint unsigned value = data[SFH_REC_FV_LSB+:SFH_FV_W];
    int rc;
    n_records++;
    kind_count[kind]++;
    if (trace && kind > SFH_RK_MSG_REPLAY)
      $display("[%0d] record kind %0d sym %0d seq %0d value %h", cycle, kind, symbol, seq, value);
    if (kind != SFH_RK_CORRECTION && kind > SFH_RK_MSG_REPLAY && correction_expect.size() > 0) begin
      fail($sformatf(
           "missing CORRECTION for sym %0d after the bad verdict at %0d",
           correction_expect[0],
           verdict_first
           ));
      correction_expect.delete();
    end
    if (session_cycle != 0 && kind <= SFH_RK_MSG_REPLAY) msgs_after_session++;
    case (kind)
      SFH_RK_MSG_COMMITTED, SFH_RK_MSG_PROVISIONAL, SFH_RK_MSG_SPECULATIVE, SFH_RK_MSG_REPLAY:
      message_record(kind, symbol, seq, value);
      SFH_RK_VERDICT: verdict_record(seq, value);
      SFH_RK_CORRECTION: correction_record(symbol, seq, value);
      SFH_RK_COMMIT: commit_record(seq);
      SFH_RK_SYM_COMMIT: sym_commit_record(symbol, seq, value);
      SFH_RK_LOST: lost_record(seq, value);
      SFH_RK_RESTORE: restore_record(symbol, seq, value);
      SFH_RK_SESSION: begin
        retire_session();
        epoch_end.push_back(cycle);
        end_all_shut();
        restore_seq.delete();
        session_index++;
        rc = sfh_dpi_session(seq, value);
        if (rc != SFH_M_OK) fail($sformatf("SESSION %h refused by the model (code %0d)", seq, rc));
        close_gaps(0, 0, 0, skew_bound());
        all_stale_since = cycle;
        stale_since.delete();
        session_cycle = cycle;
      end
      default: fail($sformatf("record of undefined kind %0d", kind));
    endcase
`ifdef SFH_NO_SPEC
    if (kind == SFH_RK_SYM_COMMIT) fail($sformatf("SYM_COMMIT record for sym %0d in a build without speculation", symbol));
`endif
    if (check_queue.size() > 0) run_checks();
    if (symbol != 0 && (kind == SFH_RK_COMMIT || kind == SFH_RK_LOST || kind == SFH_RK_SESSION))
      fail($sformatf("record kind %0d carries symbol %0d", kind, symbol));
  endfunction

  // hedges
  function automatic void hedge(input logic [63:0] data);
    hedge_t h;
    n_hedges++;
    h.cycle = cycle;
    h.symbol = data[SFH_HDG_SYM_LSB+:SFH_SYM_W];
    h.value = data[SFH_HDG_FV_LSB+:SFH_FV_W];
    h.up = data[SFH_HDG_UP_BIT];
    if (trace) $display("[%0d] hedge sym %0d value %h up %0d", cycle, h.symbol, h.value, h.up);
    if (data[63:61] != 0) fail($sformatf("hedge reserved bits %b", data[63:61]));
    hedges.push_back(h);
    if (exact_hedges) begin
      observed[h.symbol].push_back(h);
      match_hedges(h.symbol);
    end else if (last_hedge.exists(h.symbol)) begin
      hedge_t p = last_hedge[h.symbol];
      longint unsigned band = sfh_dpi_cfg_read(SFH_REG_BAND_BASE + 4 * h.symbol);
      longint unsigned distance = h.value > p.value ? h.value - p.value : p.value - h.value;
      if (distance <= band || h.up != (h.value > p.value))
        fail($sformatf(
             "hedge sym %0d value %h up %0d after hedge value %h with band %0d",
             h.symbol,
             h.value,
             h.up,
             p.value,
             band
             ));
    end
    last_hedge[h.symbol] = h;
  endfunction

  // The upper part of a split gap can take a free entry and continue the attempts of its gap, so
  // its first request there is a retry. The entry takes the state of the gap whose first request
  // covered it, with no acceptance yet, because the two parts share the timeout of that gap.
  function automatic void split_part(input int unsigned g, input longint unsigned first,
                                     input longint unsigned count, input int unsigned attempt);
    for (int i = request_log.size() - 1; i >= 0; i--) begin
      int unsigned k = request_log[i].entry;
      if (k == g || !gaps[k].valid || request_log[i].attempt != 0) continue;
      if (first >= request_log[i].first && first + count <= request_log[i].first + request_log[i].count) begin
        gaps[g] = gaps[k];
        gaps[g].attempt = attempt - 1;
        gaps[g].last_accept = 0;
        return;
      end
    end
  endfunction

  // gap requests
  function automatic void gap_offer(input logic [159:0] data);
    int unsigned g = data[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];
    int unsigned attempt = data[SFH_GREQ_ATTEMPT_LSB+:8];
    longint unsigned first = data[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W];
    longint unsigned count = data[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W];
    longint unsigned session, start;
    if (trace)
      $display(
          "[%0d] gap request entry %0d first %0d count %0d attempt %0d",
          cycle,
          g,
          first,
          count,
          attempt
      );
    if (data[159:154] != 0) fail($sformatf("gap request reserved bits %b", data[159:154]));
    if (count == 0) fail($sformatf("gap request for %0d with count zero", first));
    if (sfh_dpi_session_started(
            session, start
        ) && data[SFH_GREQ_SESSION_LSB+:SFH_SESSION_W] != session)
      fail($sformatf(
           "gap request session %h, current %h", data[SFH_GREQ_SESSION_LSB+:SFH_SESSION_W], session
           ));
    for (longint unsigned s = first; s < first + count; s++)
    if (entries.exists(s) && entries[s].status == ST_FINAL)
      fail($sformatf("gap request %0d+%0d covers committed seq %0d", first, count, s));
    if (attempt == 0) begin
      gaps[g].valid   = 1'b1;
      gaps[g].opened  = cycle;
      gaps[g].stall   = 0;
      gaps[g].attempt = 0;
      gaps[g].timeout = req_timeout;
      if (gap_window_open == NEVER) gap_window_open = cycle;
      begin
        int unsigned open_now = 0;
        foreach (gaps[k]) open_now += gaps[k].valid;
        if (open_now > max_open_gaps) max_open_gaps = open_now;
      end
      request_first = first;
      request_count = count;
      request_cycle = cycle;
    end else begin
      if (!gaps[g].valid) split_part(g, first, count, attempt);
      if (!gaps[g].valid)
        fail($sformatf("retry %0d of gap entry %0d with no first request", attempt, g));
      else if (attempt != gaps[g].attempt + 1)
        fail($sformatf("gap entry %0d attempt %0d after %0d", g, attempt, gaps[g].attempt));
      else if (attempt > retry_limit)
        fail($sformatf("gap entry %0d attempt %0d past the retry limit", g, attempt));
      else if (cycle < gaps[g].last_accept + gaps[g].timeout)
        fail($sformatf(
             "gap entry %0d retried %0d cycles after acceptance", g, cycle - gaps[g].last_accept));
      gaps[g].attempt = attempt;
    end
    gaps[g].first = first;
    gaps[g].count = count;
  endfunction

  // port monitors
  always @(posedge clk) begin
    if (!rec_tvalid) valid_run_start = cycle + 1;
    if (active) begin
      if (hold_valid && (!rec_tvalid || rec_tdata !== hold_data))
        fail("record stream changed while stalled");
      if (rec_tvalid && rec_tready) record(rec_tdata);
      hold_valid = rec_tvalid && !rec_tready;
      hold_data  = rec_tdata;

      if (hdg_tvalid) hedge(hdg_tdata);

      if (gap_hold_valid && (!gap_tvalid || gap_tdata !== gap_hold_data))
        fail("gap request changed while stalled");
      if (gap_tvalid && !gap_hold_valid) begin
        request_t r;
        r.cycle = cycle;
        r.first = gap_tdata[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W];
        r.count = gap_tdata[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W];
        r.attempt = gap_tdata[SFH_GREQ_ATTEMPT_LSB+:8];
        r.entry = gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];
        request_log.push_back(r);
        gap_offer(gap_tdata);
      end
      if (gap_tvalid && gap_tready) begin
        automatic int unsigned g = gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];
        gaps[g].last_accept = cycle;
        gaps[g].timeout = req_timeout;
        if (gap_tdata[SFH_GREQ_ATTEMPT_LSB+:8] == 0) n_requests++;
        else n_retries++;
      end
      if (gap_tvalid && !gap_tready) gaps[gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W]].stall++;
      gap_hold_valid = gap_tvalid && !gap_tready;
      gap_hold_data  = gap_tdata;
    end else begin
      hold_valid = 1'b0;
      gap_hold_valid = 1'b0;
    end
  end

  function automatic void add_point(input int unsigned symbol, input int unsigned epoch,
                                    input longint unsigned seq, input longint unsigned value);
    point_t p;
    int at;
    p.epoch = epoch;
    p.seq = seq;
    p.value = value;
    at = value_points[symbol].size();
    while (at > 0 && (value_points[symbol][at-1].epoch > epoch ||
                      (value_points[symbol][at-1].epoch == epoch && value_points[symbol][at-1].seq > seq)))
      at--;
    value_points[symbol].insert(at, p);
  endfunction

  function automatic int unsigned epoch_of(input longint unsigned at_cycle);
    int unsigned n = 0;
    foreach (epoch_end[i]) if (epoch_end[i] <= at_cycle) n++;
    return n;
  endfunction

  // final message records of the session as committed values, a replaced speculative value excluded
  function automatic void collect_points();
    foreach (entries[s])
    if (entries[s].status == ST_FINAL || entries[s].status == ST_SOFT)
      add_point(entries[s].symbol, epoch_of(entries[s].cycle), s, entries[s].value);
  endfunction

  function automatic bit point_before(input point_t a, input int unsigned epoch,
                                      input longint unsigned seq);
    return a.epoch < epoch || (a.epoch == epoch && a.seq < seq);
  endfunction

  // Every hedge carries a committed value of its symbol, in the order of those values. A value
  // from before a LOST or SESSION record cannot leave after that record, and once a COMMIT record
  // has made a symbol's speculative records final no older value of the symbol can leave.
  function automatic void check_hedge_values();
    int next[int unsigned];
    foreach (hedges[i]) begin
      hedge_t h = hedges[i];
      int unsigned floor_epoch = 0;
      longint unsigned floor_seq = 0;
      int found = -1, older = -1, ended = -1, below = -1;
      if (!next.exists(h.symbol)) next[h.symbol] = 0;
      foreach (flips[f])
      if (flips[f].symbol == h.symbol && flips[f].cycle <= h.cycle + OUT_SKEW &&
          (flips[f].epoch > floor_epoch || (flips[f].epoch == floor_epoch && flips[f].seq > floor_seq))) begin
        floor_epoch = flips[f].epoch;
        floor_seq = flips[f].seq;
      end
      if (value_points.exists(h.symbol))
        foreach (value_points[h.symbol][j]) begin
          point_t p = value_points[h.symbol][j];
          if (p.value != h.value) continue;
          if (p.epoch < epoch_end.size() && h.cycle >= epoch_end[p.epoch]) begin
            if (ended < 0) ended = j;
          end else if (point_before(p, floor_epoch, floor_seq)) begin
            if (below < 0 || j > below) below = j;
          end else if (j < next[h.symbol]) older = j;
          else if (found < 0) found = j;
        end
      if (found >= 0) next[h.symbol] = found;
      else if (older >= 0)
        fail($sformatf(
             "hedge sym %0d value %h at cycle %0d goes back to its value of seq %0d after a hedge of seq %0d",
             h.symbol,
             h.value,
             h.cycle,
             value_points[h.symbol][older].seq,
             value_points[h.symbol][next[h.symbol]].seq
             ));
      else if (below >= 0)
        fail($sformatf(
             "hedge sym %0d value %h at cycle %0d carries its value of seq %0d, older than seq %0d made final by a COMMIT record",
             h.symbol,
             h.value,
             h.cycle,
             value_points[h.symbol][below].seq,
             floor_seq
             ));
      else if (ended >= 0)
        fail($sformatf(
             "hedge sym %0d value %h at cycle %0d carries its value of seq %0d from before the LOST or SESSION record at cycle %0d",
             h.symbol,
             h.value,
             h.cycle,
             value_points[h.symbol][ended].seq,
             epoch_end[value_points[h.symbol][ended].epoch]
             ));
      else
        fail($sformatf(
             "hedge sym %0d value %h at cycle %0d carries no committed value of the symbol",
             h.symbol,
             h.value,
             h.cycle
             ));
    end
  endfunction

  // a hedge inside a window where the gate must be shut
  function automatic void check_hedge_windows();
    foreach (hedges[i]) begin
      hedge_t h = hedges[i];
      foreach (windows[w])
      if ((windows[w].all_symbols || windows[w].symbol == h.symbol) && h.cycle >= windows[w].open &&
            h.cycle < windows[w].close)
        fail($sformatf(
             "hedge sym %0d at cycle %0d inside a closed gate window %0d..%0d",
             h.symbol,
             h.cycle,
             windows[w].open,
             windows[w].close
             ));
      if (gap_window_open != NEVER && h.cycle >= gap_window_open)
        fail($sformatf(
             "hedge sym %0d at cycle %0d with a gap open since %0d",
             h.symbol,
             h.cycle,
             gap_window_open
             ));
      if (all_stale_since != NEVER && h.cycle >= all_stale_since && !(stale_since.exists(
              h.symbol
          ) && stale_since[h.symbol] == NEVER))
        fail($sformatf("hedge sym %0d at cycle %0d after every symbol went stale", h.symbol, h.cycle
             ));
      if (stale_since.exists(
              h.symbol
          ) && stale_since[h.symbol] != NEVER && h.cycle >= stale_since[h.symbol])
        fail($sformatf("hedge sym %0d at cycle %0d while stale", h.symbol, h.cycle));
    end
  endfunction

  // final message records of the session per symbol in sequence order, then its restores and losses
  function automatic void dump_committed();
    string per_symbol[int unsigned][$];
    foreach (entries[s])
    if (entries[s].status == ST_FINAL || entries[s].status == ST_SOFT)
      per_symbol[entries[s].symbol].push_back(
          $sformatf("%0d record %0d %0d %h", session_index, entries[s].symbol, s, entries[s].value)
      );
    foreach (per_symbol[y]) foreach (per_symbol[y][i]) committed_dump.push_back(per_symbol[y][i]);
    foreach (session_events[i]) committed_dump.push_back(session_events[i]);
    session_events.delete();
  endfunction

  function automatic bit write_committed(input string path, input bit start, input bit checked);
    int fd = $fopen(path, "w");
    if (fd == 0) return 1'b0;
    if (!start) begin
      foreach (committed_dump[i]) $fdisplay(fd, "%s", committed_dump[i]);
      $fdisplay(fd, "end of run, %s", checked ? "final check done" : "no final check");
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  // end of run: the stream is quiet and no gap is open
  function automatic void final_check(input longint unsigned end_seq);
    longint unsigned session, start, reached;
    int has_record, symbol;
    longint unsigned value;
    int rc;
    run_checks();
    foreach (check_queue[i])
    fail($sformatf("seq %0d committed but the model never learned what precedes it", check_queue[i]
         ));
    if (prov_list.size() > 0)
      fail($sformatf("%0d PROVISIONAL records never got a VERDICT", prov_list.size()));
    foreach (replay_pending[y])
    fail($sformatf("REPLAY records of sym %0d never got a SYM_COMMIT", y));
    if (correction_expect.size() > 0)
      fail($sformatf("missing CORRECTION for sym %0d", correction_expect[0]));
    foreach (entries[s])
    if (entries[s].status == ST_SPEC) fail($sformatf("SPECULATIVE seq %0d never committed", s));
    if (!sfh_dpi_session_started(session, start)) begin
      if (entries.size() > 0) fail("records seen but the model never started a session");
    end else begin
      rc = sfh_dpi_advance(end_seq, reached);
      if (rc != SFH_M_OK)
        fail($sformatf("sequence %0d neither delivered nor reported lost", reached));
      for (longint unsigned s = start; s < end_seq; s++) begin
        rc = sfh_dpi_expect(s, has_record, symbol, value);
        if (rc != SFH_M_OK) break;
        if (has_record && !entries.exists(s))
          fail($sformatf("seq %0d (sym %0d) has no final record", s, symbol));
        else if (!has_record && entries.exists(s))
          fail($sformatf(
               "seq %0d has a record (kind %0d sym %0d) but the model expects none",
               s,
               entries[s].kind,
               entries[s].symbol
               ));
        else if (has_record && (entries[s].symbol != symbol || entries[s].value != value))
          fail($sformatf(
               "seq %0d final value: expected sym %0d value %h, seen sym %0d value %h",
               s,
               symbol,
               value,
               entries[s].symbol,
               entries[s].value
               ));
      end
      last_final_seq.delete();
      foreach (entries[s2])
      if (!last_final_seq.exists(entries[s2].symbol) || last_final_seq[entries[s2].symbol] < s2)
        last_final_seq[entries[s2].symbol] = s2;
      for (int unsigned y = 0; y < symbols; y++) begin
        sfh_state_t st;
        int stale;
        sfh_dpi_symbol(y, st, stale);
        if (stale) continue;
        if (st[SFH_SST_APPLIED_LSB+:SFH_SEQ_W] >= start && st[SFH_SST_FV_VALID_BIT]) begin
          longint unsigned applied = st[SFH_SST_APPLIED_LSB+:SFH_SEQ_W];
          if (restored_at(y, applied)) begin
            if (restore_value[y] != st[SFH_SST_FV_LSB+:SFH_FV_W])
              fail($sformatf(
                   "sym %0d ends at its restore point %0d with value %h, model %h",
                   y,
                   applied,
                   restore_value[y],
                   st[SFH_SST_FV_LSB+:SFH_FV_W]
                   ));
          end else if (!last_final_seq.exists(y) || last_final_seq[y] != applied)
            fail($sformatf(
                 "sym %0d applied point %0d, last committed record at %0d",
                 y,
                 applied,
                 last_final_seq.exists(
                     y
                 ) ? last_final_seq[y] : 0
                 ));
          else if (entries.exists(
                  applied
              ) && entries[applied].value != st[SFH_SST_FV_LSB+:SFH_FV_W])
            fail($sformatf(
                 "sym %0d final value %h, model %h",
                 y,
                 entries[applied].value,
                 st[SFH_SST_FV_LSB+:SFH_FV_W]
                 ));
        end
        // a restore is no message record, so no hedge decision follows it
        if (!exact_hedges && last_hedge.exists(y) && !restored_at(y, st[SFH_SST_APPLIED_LSB+:SFH_SEQ_W])) begin
          longint unsigned band = sfh_dpi_cfg_read(SFH_REG_BAND_BASE + 4 * y);
          longint unsigned fv = st[SFH_SST_FV_LSB+:SFH_FV_W];
          longint unsigned distance = fv > last_hedge[y].value ? fv - last_hedge[y].value : last_hedge[y].value - fv;
          if (distance > band)
            fail($sformatf(
                 "sym %0d ends %h away from its last hedge with band %0d, a hedge is missing",
                 y,
                 distance,
                 band
                 ));
        end
      end
    end
    dump_committed();
    collect_points();
    check_hedge_values();
    foreach (shut_from[y])
    fail($sformatf("sym %0d restored but its record at %0d never came", y, shut_until[y]));
    if (exact_hedges) begin
      foreach (predicted[y])
      if (predicted[y].size() > 0)
        fail($sformatf("hedge sym %0d value %h expected, not seen", y, predicted[y][0].value));
      foreach (observed[y])
      if (observed[y].size() > 0)
        fail($sformatf("hedge sym %0d value %h seen, not expected", y, observed[y][0].value));
    end
    check_hedge_windows();
  endfunction

endmodule
