  // speculation cases: walks, closes, table writes and far snapshots
  localparam int unsigned CLOSE_PER_MESSAGE = 2;
  localparam int unsigned CLOSE_SLACK = 40;
  localparam int unsigned STALL_ALLOWANCE = 40;
  localparam int unsigned WALKING_SYMBOL = 0;
  localparam int unsigned FAR_SYMBOL = 7;
  localparam longint unsigned FAR_SESSION_START = 1000000;
  localparam longint unsigned FAR_AHEAD = 64'h8000_0000_0000_0005;
  localparam int unsigned SHORT_BWAIT = 100;
  localparam int unsigned RECORD_PATH_CYCLES = 24;

  typedef struct {
    longint unsigned cycle;
    longint unsigned clock;
    longint unsigned stalled;
    int unsigned     writes;
    longint unsigned seq;
    longint unsigned count;
    int unsigned     symbol;
  } port_mark_t;

  typedef struct {
    int unsigned     symbol;
    longint unsigned verdict_cycle;
    longint unsigned verdict_first;
    longint unsigned verdict_count;
    longint unsigned finish_cycle;
    longint unsigned finish_seq;
    longint signed   counted;
    longint unsigned limit;
    longint unsigned stalled;
  } walk_finish_t;

  // The bound clock counts the cycles the walk-finish bound counts: a cycle with m_rec_tready low
  // and the 40 cycles after each run of them are left out. Table writes are counted separately.
  longint unsigned bound_clock = 0;
  longint unsigned stalled_cycles = 0;
  int unsigned allowance_left = 0;
  int unsigned table_writes_done = 0;
  longint unsigned table_write_cycles[$];
  port_mark_t good_verdicts[$];
  port_mark_t sym_commits[$];
  longint unsigned replayed_at[longint unsigned];
  longint unsigned void_cycles[$];
  bit walking_now[int unsigned];
  walk_finish_t walk_finishes[$];
  longint unsigned final_seqs[int unsigned][$];

  // record stalls after a good VERDICT while the watched symbol walks
  bit stall_on_verdict = 1'b0;
  int unsigned stall_symbol = WALKING_SYMBOL;
  int unsigned stall_min = 1;
  int unsigned stall_max = 1;
  int unsigned stall_left = 0;
  int unsigned stall_wait = 0;
  int unsigned stalls_started = 0;

  always @(posedge clk)
    if (!monitors_on) allowance_left = 0;
    else begin
      if (!m_rec_tready) begin
        allowance_left = STALL_ALLOWANCE;
        stalled_cycles++;
      end else if (allowance_left > 0) allowance_left--;
      else bound_clock++;

      if (m_rec_tvalid && m_rec_tready) begin
        automatic port_mark_t mark;
        automatic int unsigned kind = m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W];
        mark.cycle = cycle;
        mark.clock = bound_clock;
        mark.stalled = stalled_cycles;
        mark.writes = table_writes_done;
        mark.seq = m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
        mark.count = m_rec_tdata[SFH_REC_FV_LSB+:16];
        mark.symbol = m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W];
        case (kind)
          SFH_RK_MSG_REPLAY: begin
            replayed_at[mark.seq] = cycle;
            walking_now[mark.symbol] = 1'b1;
          end
          SFH_RK_SYM_COMMIT: begin
            sym_commits.push_back(mark);
            walking_now[mark.symbol] = 1'b0;
          end
          SFH_RK_VERDICT:
          if (m_rec_tdata[SFH_REC_FV_LSB+47]) begin
            good_verdicts.push_back(mark);
            if (stall_on_verdict && walking_now.exists(stall_symbol) && walking_now[stall_symbol]) begin
              stall_wait = $urandom_range(STALL_ALLOWANCE, 0);
              stall_left = $urandom_range(stall_max, stall_min);
              stalls_started++;
            end
          end else void_cycles.push_back(cycle);
          SFH_RK_LOST, SFH_RK_SESSION: void_cycles.push_back(cycle);
          default: ;
        endcase
      end

      if (stall_on_verdict) begin
        if (stall_wait > 0) begin
          rec_ready_ppm = 1000000;
          stall_wait--;
        end else if (stall_left > 0) begin
          rec_ready_ppm = 0;
          stall_left--;
        end else rec_ready_ppm = 1000000;
      end
    end

  // final message records per symbol, in sequence order
  function automatic void collect_final_seqs();
    final_seqs.delete();
    foreach (u_sb.entries[s]) final_seqs[u_sb.entries[s].symbol].push_back(s);
  endfunction

  // the symbol's last final record below seq, zero when none
  function automatic longint unsigned last_final_below(input int unsigned symbol, input longint unsigned seq);
    int lo = 0, hi;
    if (!final_seqs.exists(symbol)) return 0;
    hi = final_seqs[symbol].size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (final_seqs[symbol][mid] < seq) lo = mid + 1;
      else hi = mid;
    end
    return lo == 0 ? 0 : final_seqs[symbol][lo-1];
  endfunction

  function automatic bit voided_between(input longint unsigned from, input longint unsigned to);
    foreach (void_cycles[i]) if (void_cycles[i] > from && void_cycles[i] < to) return 1'b1;
    return 1'b0;
  endfunction

  // A symbol whose REPLAY record of its last message below a good cut-through frame went out
  // before that frame's VERDICT record, with no SYM_COMMIT between them, was lagging and caught up.
  // Its SYM_COMMIT must follow within 2n + 40 counted cycles, less one per table write.
  task automatic check_walk_finish(input string name);
    longint signed worst_margin = 64'sh7FFF_FFFF_FFFF_FFFF;
    collect_final_seqs();
    walk_finishes.delete();
    foreach (good_verdicts[v]) begin
      for (int unsigned y = 0; y < u_sb.symbols; y++) begin
        longint unsigned below = last_final_below(y, good_verdicts[v].seq), replay;
        bit clean_between = 1'b0;
        int finish = -1;
        walk_finish_t w;
        if (below == 0 || u_sb.entries[below].kind != SFH_RK_MSG_REPLAY || !replayed_at.exists(below)) continue;
        replay = replayed_at[below];
        if (replay >= good_verdicts[v].cycle) continue;
        foreach (sym_commits[c])
          if (sym_commits[c].symbol == y && sym_commits[c].cycle > replay &&
              sym_commits[c].cycle < good_verdicts[v].cycle)
            clean_between = 1'b1;
        if (clean_between) continue;
        foreach (sym_commits[c])
          if (finish < 0 && sym_commits[c].symbol == y && sym_commits[c].cycle > good_verdicts[v].cycle)
            finish = c;
        if (finish < 0) begin
          if (!voided_between(good_verdicts[v].cycle, cycle))
            fail($sformatf("%s: sym %0d caught up at the VERDICT %0d+%0d (cycle %0d) and never turned clean",
                           name, y, good_verdicts[v].seq, good_verdicts[v].count, good_verdicts[v].cycle));
          continue;
        end
        if (voided_between(good_verdicts[v].cycle, sym_commits[finish].cycle)) continue;
        w.symbol = y;
        w.verdict_cycle = good_verdicts[v].cycle;
        w.verdict_first = good_verdicts[v].seq;
        w.verdict_count = good_verdicts[v].count;
        w.finish_cycle = sym_commits[finish].cycle;
        w.finish_seq = sym_commits[finish].seq;
        w.counted = longint'(sym_commits[finish].clock - good_verdicts[v].clock) -
            longint'(sym_commits[finish].writes - good_verdicts[v].writes);
        w.limit = CLOSE_PER_MESSAGE * good_verdicts[v].count + CLOSE_SLACK;
        w.stalled = sym_commits[finish].stalled - good_verdicts[v].stalled;
        walk_finishes.push_back(w);
        if (longint'(w.limit) - w.counted < worst_margin) worst_margin = longint'(w.limit) - w.counted;
        $display("%s: sym %0d caught up at the VERDICT %0d+%0d (cycle %0d), SYM_COMMIT at %0d after %0d cycles, %0d counted (%0d stalled), limit %0d",
                 name, y, w.verdict_first, w.verdict_count, w.verdict_cycle, w.finish_cycle,
                 w.finish_cycle - w.verdict_cycle, w.counted, w.stalled, w.limit);
        if (w.counted > longint'(w.limit))
          fail($sformatf("%s: sym %0d SYM_COMMIT %0d counted cycles after the VERDICT %0d+%0d it caught up with, limit %0d",
                         name, y, w.counted, w.verdict_first, w.verdict_count, w.limit));
      end
    end
    $display("%s: %0d walks caught up at a VERDICT, worst margin %0d cycles", name, walk_finishes.size(),
             walk_finishes.size() > 0 ? worst_margin : 0);
  endtask

  // a locator entry of the venue's set-up written again unchanged, one table write
  task automatic rewrite_locator(input int unsigned symbol);
    int unsigned addr, data, key = 0, index = 0;
    bit found = 1'b0;
    int n = sfh_dpi_venue_apb_count();
    for (int i = 1; i + 1 < n && !found; i++) begin
      sfh_dpi_venue_apb_get(i, addr, data);
      if (addr != SFH_REG_LOC_DATA || data[11:0] != symbol[11:0]) continue;
      sfh_dpi_venue_apb_get(i - 1, addr, key);
      sfh_dpi_venue_apb_get(i + 1, addr, index);
      found = 1'b1;
      apb_write(SFH_REG_LOC_KEY, key);
      apb_write(SFH_REG_LOC_DATA, data);
      apb_write(SFH_REG_LOC_INDEX, index);
      apb_write(SFH_REG_LOC_CMD, 1);
      table_writes_done++;
      table_write_cycles.push_back(cycle);
    end
    if (!found) fail($sformatf("no locator write of sym %0d in the venue set-up", symbol));
  endtask

  function automatic int frame_at(input longint unsigned first);
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 0 && u_sb.frames[i].verdict == 0 && u_sb.frames[i].first == first &&
          u_sb.frames[i].count > 0)
        return i;
    return -1;
  endfunction

  function automatic int unsigned final_replays(input int unsigned symbol);
    int unsigned n = 0;
    foreach (u_sb.entries[s]) if (u_sb.entries[s].symbol == symbol && u_sb.entries[s].kind == SFH_RK_MSG_REPLAY) n++;
    return n;
  endfunction

  // Two speculative symbols with chains take post-gap messages in turn while the held frames
  // drain, and locator table writes take slots from the drain. The fill then poisons both, so
  // both walk.
  task automatic test_spc_table_write_drain();
    longint unsigned gap_end, drain_first = ~64'd0, drain_last = 0, request_seen = 0, deadline;
    int unsigned during = 0, turns = 0, held = 0;
    venue_directed(2, 1'b0);
    knob("round_robin", 1);
    knob("idle_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 24);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 800;
    u_agent.delay_max = 800;
    bring_up();
    start_traffic();

    // the held frames drain from the end of B-wait, when the request goes out
    deadline = cycle + 20000;
    while (!m_gap_tvalid && cycle < deadline) @(posedge clk);
    request_seen = cycle;
    if (!m_gap_tvalid) fail("no gap request within 20,000 cycles");
    while (cycle < request_seen + 400) rewrite_locator(table_writes_done % 2);
    finish_run(80);
    check_walk_finish("spc_table_write_drain");

    if (u_sb.request_log.size() == 0) return;
    gap_end = u_sb.request_log[0].first + u_sb.request_log[0].count;
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 0 && u_sb.frames[i].verdict == 0 && u_sb.frames[i].first >= gap_end &&
          u_sb.frames[i].last_beat < request_seen)
        for (longint unsigned s = u_sb.frames[i].first; s < u_sb.frames[i].first + u_sb.frames[i].count; s++) begin
          held++;
          if (u_sb.record_cycle.exists(s)) begin
            if (u_sb.record_cycle[s] < drain_first) drain_first = u_sb.record_cycle[s];
            if (u_sb.record_cycle[s] > drain_last) drain_last = u_sb.record_cycle[s];
          end
          if (s > gap_end && u_sb.entries.exists(s) && u_sb.entries.exists(s - 1) &&
              u_sb.entries[s].symbol != u_sb.entries[s-1].symbol)
            turns++;
        end
    foreach (table_write_cycles[i])
      if (table_write_cycles[i] + RECORD_PATH_CYCLES >= drain_first && table_write_cycles[i] <= drain_last) during++;
    $display("spc_table_write_drain: gap %0d+%0d, %0d held messages with %0d changes of symbol, drained at the port from %0d to %0d, %0d of %0d table writes inside",
             u_sb.request_log[0].first, u_sb.request_log[0].count, held, turns, drain_first, drain_last,
             during, table_writes_done);
    if (held < 16) fail($sformatf("only %0d messages were held behind the gap", held));
    if (turns + 1 < held) fail("the held messages do not alternate between the two symbols");
    if (during == 0) fail("no table write landed while the held frames drained");
    for (int unsigned y = 0; y < 2; y++)
      if (final_replays(y) == 0) fail($sformatf("sym %0d never walked", y));
    require_kind(SFH_RK_COMMIT, "COMMIT");
  endtask

  // Symbol w leads every frame. Its walk is still running when a short B-wait of a new gap ends, so
  // it applies the last rows below the gap while post-gap frames append rows of w. Each of those
  // frames starts with w, and a third gap opens right behind the first two.
  task automatic test_spc_hold_during_close();
    longint unsigned deadline, second_drop, gap_start, gap_end, last_w, real_at = 0;
    longint unsigned flip_cycle = 0, flip_seq = 0, next_first;
    int post, next;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 16);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 700000);
    knob("lead_symbol", WALKING_SYMBOL + 1);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    extra_addr = '{SFH_REG_BWAIT};
    extra_data = '{SHORT_BWAIT};
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 5000;
    u_agent.delay_max = 5000;
    bring_up();
    start_traffic();

    deadline = cycle + 60000;
    while (!(walking_now.exists(WALKING_SYMBOL) && walking_now[WALKING_SYMBOL]) && cycle < deadline)
      @(posedge clk);
    if (cycle >= deadline) fail($sformatf("sym %0d never walked", WALKING_SYMBOL));
    second_drop = sfh_dpi_venue_frames() + 1;
    sfh_dpi_venue_plan(second_drop, PLAN_DROP, 0);
    sfh_dpi_venue_plan(second_drop + 3, PLAN_DROP, 0);
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    finish_run(second_drop + 150);
    check_walk_finish("spc_hold_during_close");

    find_line_a_holes();
    if (hole_first.size() < 3) begin
      fail($sformatf("%0d losses revealed on line A, three wanted", hole_first.size()));
      return;
    end
    gap_start = hole_first[1];
    gap_end = hole_end[1];
    collect_final_seqs();
    last_w = last_final_below(WALKING_SYMBOL, gap_start);
    foreach (u_sb.request_log[i])
      if (real_at == 0 && u_sb.request_log[i].first == gap_start) real_at = u_sb.request_log[i].cycle;
    foreach (sym_commits[c])
      if (flip_cycle == 0 && sym_commits[c].symbol == WALKING_SYMBOL && replayed_at.exists(last_w) &&
          sym_commits[c].cycle > replayed_at[last_w]) begin
        flip_cycle = sym_commits[c].cycle;
        flip_seq = sym_commits[c].seq;
      end
    post = frame_at(gap_end);
    next_first = post >= 0 ? u_sb.frames[post].first + u_sb.frames[post].count : 0;
    next = frame_at(next_first);
    $display("spc_hold_during_close: gap %0d to %0d requested at %0d, sym %0d last row below it %0d replayed at %0d, SYM_COMMIT %0d at %0d, next frame at %0d, third gap at %0d",
             gap_start, gap_end - 1, real_at, WALKING_SYMBOL, last_w,
             replayed_at.exists(last_w) ? replayed_at[last_w] : 0, flip_seq, flip_cycle, next_first,
             hole_first[2]);

    // the case as planned
    if (last_w == 0 || u_sb.entries[last_w].kind != SFH_RK_MSG_REPLAY || !replayed_at.exists(last_w)) begin
      fail($sformatf("sym %0d was not walking below the gap at %0d", WALKING_SYMBOL, gap_start));
      return;
    end
    // the request goes out when B-wait ends and the held frames start to drain
    if (real_at == 0) fail($sformatf("no request for the gap at %0d", gap_start));
    else if (replayed_at[last_w] <= real_at)
      fail($sformatf("sym %0d replayed its last row below the gap before B-wait ended", WALKING_SYMBOL));
    if (flip_cycle != 0 && flip_cycle < real_at)
      fail($sformatf("sym %0d finished its walk before B-wait ended", WALKING_SYMBOL));
    if (post < 0 || next < 0 || !u_sb.entries.exists(gap_end) || !u_sb.entries.exists(next_first) ||
        u_sb.entries[gap_end].symbol != WALKING_SYMBOL || u_sb.entries[next_first].symbol != WALKING_SYMBOL)
      fail($sformatf("the first post-gap frame or the frame after it does not start with sym %0d", WALKING_SYMBOL));
    if (hole_first[2] < next_first + u_sb.frames[next].count)
      fail("the third gap does not open behind the frame after the first post-gap frame");

    // every row of w below the gap is committed by the flip at the gap
    if (flip_cycle == 0) fail($sformatf("sym %0d never turned clean or flipped at the gap", WALKING_SYMBOL));
    else if (flip_seq != last_w)
      fail($sformatf("sym %0d flipped at %0d, its last row below the gap at %0d is %0d", WALKING_SYMBOL,
                     flip_seq, gap_start, last_w));
  endtask

  // A stale symbol is restored as of a sequence number 2^63 + 5 beyond expected with no gap open.
  // Its later messages lie at or below N, so they only consume their numbers, and the others keep
  // committing.
  task automatic test_spc_snapshot_far_ahead();
    logic [31:0] lo, hi, commit_lo, commit_hi, status;
    longint unsigned as_of, far, restored_far = 0, deadline;
    int unsigned later = 0, far_records = 0;
    gap_setup(8, 10);
    knob("first_seq", FAR_SESSION_START);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{150, 2000, 1};
    check_late_counts = 1'b1;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(200);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);
    pause_lines(300);

    as_of = line_end() - 1;
    snapshot(0, FAR_SYMBOL, as_of, 3);
    deadline = cycle + 5000;
    while (u_sb.kind_count[SFH_RK_RESTORE] < FAR_SYMBOL && cycle < deadline) @(posedge clk);
    repeat (200) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_COMMIT_HI, commit_hi);
    apb_read(SFH_REG_STATUS, status);
    far = {hi, lo} + FAR_AHEAD;
    $display("spc_snapshot_far_ahead: EXPECTED %0d, COMMIT %0d, STATUS %h, snapshot of sym %0d as of %0d",
             {hi, lo}, {commit_hi, commit_lo}, status, FAR_SYMBOL, far);
    if ({hi, lo} < FAR_SESSION_START || {commit_hi, commit_lo} != {hi, lo} || status[SFH_STATUS_GAP_ACTIVE] ||
        status[SFH_STATUS_OPEN_GAPS_LSB+:3] != 0)
      fail("a gap is open or C is not expected before the far snapshot");
    snapshot(FAR_SYMBOL, 1, far, 1);
    deadline = cycle + 5000;
    while (u_sb.kind_count[SFH_RK_RESTORE] < FAR_SYMBOL + 1 && cycle < deadline) @(posedge clk);
    // the symbol is no longer stale, so a second far snapshot is only counted
    snapshot(FAR_SYMBOL, 1, far + 1000, 1);

    // frames due while the lines paused are never sent, and that gap must fill
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    finish_run(400);
    check_walk_finish("spc_snapshot_far_ahead");

    require_restores(FAR_SYMBOL + 1);
    if (u_sb.restore_seq.exists(FAR_SYMBOL)) restored_far = u_sb.restore_seq[FAR_SYMBOL];
    if (restored_far != far)
      fail($sformatf("sym %0d restored as of %0d, the snapshot is as of %0d", FAR_SYMBOL, restored_far, far));
    foreach (u_sb.entries[s])
      if (s > as_of) begin
        if (u_sb.entries[s].symbol == FAR_SYMBOL) far_records++;
        else later++;
      end
    $display("spc_snapshot_far_ahead: %0d records of other symbols after the snapshots, %0d of sym %0d, its last message at %0d",
             later, far_records, FAR_SYMBOL, sfh_dpi_last_offered(FAR_SYMBOL));
    if (sfh_dpi_last_offered(FAR_SYMBOL) <= {hi, lo})
      fail($sformatf("sym %0d got no message after its far restore", FAR_SYMBOL));
    if (far_records != 0)
      fail($sformatf("%0d records of sym %0d at or below its restore point", far_records, FAR_SYMBOL));
    if (later == 0) fail("no record of another symbol after the far restore");
  endtask

  // Symbol 0 leads every frame, so each walk that catches up holds the first message of the next
  // frame. Both that frame and the one behind it are held to the latency target.
  task automatic test_walk_close_latency();
    int unsigned measured = 0;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    knob("lead_symbol", WALKING_SYMBOL + 1);
    plan(10, PLAN_DROP, 0);
    plan(160, PLAN_DROP, 0);
    plan(310, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    bring_up();
    start_traffic();
    finish_run(460);
    check_walk_finish("walk_close_latency");

    foreach (walk_finishes[i]) begin
      int held, behind;
      longint unsigned held_first;
      if (walk_finishes[i].symbol != WALKING_SYMBOL) continue;
      held_first = walk_finishes[i].verdict_first + walk_finishes[i].verdict_count;
      held = frame_at(held_first);
      if (held < 0) continue;
      behind = frame_at(held_first + u_sb.frames[held].count);
      for (int k = 0; k < 2; k++) begin
        int f = k == 0 ? held : behind;
        longint unsigned latency;
        if (f < 0 || !u_sb.record_cycle.exists(u_sb.frames[f].first)) continue;
        if (!u_sb.entries.exists(u_sb.frames[f].first) ||
            u_sb.entries[u_sb.frames[f].first].kind != SFH_RK_MSG_PROVISIONAL)
          continue;
        latency = u_sb.record_cycle[u_sb.frames[f].first] - u_sb.frames[f].first_beat;
        measured++;
        $display("walk_close_latency: %s frame %0d+%0d, first beat at %0d, first record at %0d, latency %0d, limit %0d",
                 k == 0 ? "held" : "next", u_sb.frames[f].first, u_sb.frames[f].count,
                 u_sb.frames[f].first_beat, u_sb.record_cycle[u_sb.frames[f].first], latency, LATENCY_LIMIT);
        if (latency > LATENCY_LIMIT)
          fail($sformatf("frame %0d+%0d %s the held message of sym %0d: latency %0d cycles, limit %0d",
                         u_sb.frames[f].first, u_sb.frames[f].count, k == 0 ? "starting with" : "behind",
                         WALKING_SYMBOL, latency, LATENCY_LIMIT));
      end
    end
    if (measured == 0) fail($sformatf("no frame followed a caught-up walk of sym %0d", WALKING_SYMBOL));
  endtask

  // record stalls of 4 to 120 cycles, starting up to 40 cycles after every good VERDICT while
  // symbol 0 walks
  task automatic test_walk_finish_after_stall();
    int unsigned stalled_walks = 0;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    plan(10, PLAN_DROP, 0);
    plan(160, PLAN_DROP, 0);
    plan(310, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    stall_on_verdict = 1'b1;
    stall_symbol = WALKING_SYMBOL;
    stall_min = 4;
    stall_max = 120;
    bring_up();
    start_traffic();
    finish_run(460);
    check_walk_finish("walk_finish_after_stall");
    foreach (walk_finishes[i])
      if (walk_finishes[i].symbol == WALKING_SYMBOL && walk_finishes[i].stalled > 0) stalled_walks++;
    $display("walk_finish_after_stall: %0d stalls started, %0d caught-up walks of sym %0d with a stall before their SYM_COMMIT",
             stalls_started, stalled_walks, WALKING_SYMBOL);
    if (stalled_walks == 0)
      fail($sformatf("no caught-up walk of sym %0d saw a record stall before its SYM_COMMIT", WALKING_SYMBOL));
  endtask

  `SFH_TOP_TEST(spc_table_write_drain)
  `SFH_TOP_TEST(spc_hold_during_close)
  `SFH_TOP_TEST(spc_snapshot_far_ahead)
  `SFH_TOP_TEST(walk_close_latency)
  `SFH_TOP_TEST(walk_finish_after_stall)

  // RESTORE records with their cycle and symbol
  localparam int unsigned DR29_SYMBOLS = 16;
  localparam int unsigned DR29_BACK = 8;
  localparam int unsigned DR29_SPACING = 80;

  longint unsigned restore_at[$];
  int unsigned restore_sym[$];

  always @(posedge clk)
    if (monitors_on && m_rec_tvalid && m_rec_tready &&
        m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_RESTORE) begin
      restore_at.push_back(cycle);
      restore_sym.push_back(m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W]);
    end

  // DR-29: symbol 0 trades in most frames and walks after its own restore. While it walks, the
  // other stale symbols are restored one by one as of a point just below expected, so each restore
  // moves the scan pointer back. One of them must land while the walk of symbol 0 closes, and its
  // SYM_COMMIT must still meet the walk-finish bound.
  task automatic test_dr29_restore_in_close();
    logic [31:0] lo, hi;
    longint unsigned deadline;
    int unsigned overlaps = 0;
    venue_directed(DR29_SYMBOLS, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    check_late_counts = 1'b1;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(700);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);

    // symbol 0 logs every message above the lost interval, then walks the rest after its rescan
    snapshot(WALKING_SYMBOL, 1, lost_last(0), 1);
    deadline = cycle + 60000;
    while (!(walking_now.exists(WALKING_SYMBOL) && walking_now[WALKING_SYMBOL]) && cycle < deadline)
      @(posedge clk);
    if (cycle >= deadline) begin
      fail($sformatf("sym %0d never walked after its restore", WALKING_SYMBOL));
      return;
    end

    for (int unsigned y = 1; y < DR29_SYMBOLS; y++) begin
      apb_read(SFH_REG_EXPECTED_LO, lo);
      apb_read(SFH_REG_EXPECTED_HI, hi);
      snapshot(y, 1, {hi, lo} - DR29_BACK, 1);
      repeat (DR29_SPACING) @(posedge clk);
    end
    finish_run(700);
    check_walk_finish("dr29_restore_in_close");
    require_restores(DR29_SYMBOLS);

    foreach (walk_finishes[w]) begin
      if (walk_finishes[w].symbol != WALKING_SYMBOL) continue;
      foreach (restore_at[r])
        if (restore_sym[r] != WALKING_SYMBOL && restore_at[r] > walk_finishes[w].verdict_cycle &&
            restore_at[r] < walk_finishes[w].finish_cycle) begin
          overlaps++;
          $display("dr29_restore_in_close: RESTORE of sym %0d at %0d, between the VERDICT at %0d and the SYM_COMMIT of sym %0d at %0d",
                   restore_sym[r], restore_at[r], walk_finishes[w].verdict_cycle, WALKING_SYMBOL,
                   walk_finishes[w].finish_cycle);
        end
    end
    if (overlaps == 0)
      fail($sformatf("no RESTORE went out while a caught-up walk of sym %0d was closing", WALKING_SYMBOL));
  endtask

  `SFH_TOP_TEST(dr29_restore_in_close)
