  // busy symbols, long chains, FIFO holds and request scheduling
  localparam int unsigned ONE_CHAIN_ROWS = 2000;
  localparam int unsigned BWAIT_LARGEST = 1024;
  localparam int unsigned REQUEST_WAIT_FACTOR = 5;
  localparam int unsigned REQUEST_WAIT_STALL = 2;
  localparam int unsigned PENDING_PER_SYMBOL = 16;
  localparam int unsigned PENDING_SLACK = 4096;
  localparam int unsigned WALK_FINISH_PER_MESSAGE = 2;
  localparam int unsigned WALK_FINISH_SLACK = 40;
  localparam int unsigned HOT_SYMBOL = 0;
  localparam int unsigned QUIET_SYMBOL = 7;

  typedef struct {
    longint unsigned offered;
    longint unsigned accepted;
    longint unsigned first;
    longint unsigned count;
    int unsigned     entry;
    int unsigned     attempt;
  } load_request_t;

  // records and requests seen by the load tests
  int unsigned watch_symbol = HOT_SYMBOL;
  int unsigned watch_speculative = 0;
  longint unsigned watch_last_seq = 0;
  longint unsigned sym_commit_cycle[int unsigned];
  longint unsigned sym_commit_seq[int unsigned];
  longint unsigned lost_record_cycle = 0;
  longint unsigned lost_record_first = 0;
  longint unsigned lost_record_length = 0;
  int unsigned lost_records = 0;
  load_request_t request_trace[$];
  longint unsigned watch_replay_cycle[longint unsigned];
  longint unsigned verdict_cycle[$];
  longint unsigned verdict_first[$];
  longint unsigned verdict_count[$];
  load_request_t request_now;
  bit request_waiting = 1'b0;
  longint unsigned stall_run = 0;
  longint unsigned longest_stall = 0;

  always @(posedge clk)
    if (!monitors_on) request_waiting = 1'b0;
    else begin
      if (m_gap_tvalid && !request_waiting) begin
        request_now.offered = cycle;
        request_now.first = m_gap_tdata[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W];
        request_now.count = m_gap_tdata[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W];
        request_now.entry = m_gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];
        request_now.attempt = m_gap_tdata[SFH_GREQ_ATTEMPT_LSB+:8];
        request_waiting = 1'b1;
      end
      if (m_gap_tvalid && !m_gap_tready) begin
        stall_run++;
        if (stall_run > longest_stall) longest_stall = stall_run;
      end else stall_run = 0;
      if (m_gap_tvalid && m_gap_tready) begin
        request_now.accepted = cycle;
        request_trace.push_back(request_now);
        request_waiting = 1'b0;
      end

      if (m_rec_tvalid && m_rec_tready) begin
        automatic int unsigned kind = m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W];
        automatic int unsigned symbol = m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W];
        automatic longint unsigned seq = m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
        if (kind == SFH_RK_MSG_SPECULATIVE && symbol == watch_symbol) begin
          watch_speculative++;
          watch_last_seq = seq;
        end
        if (kind == SFH_RK_MSG_REPLAY && symbol == watch_symbol) watch_replay_cycle[seq] = cycle;
        if (kind == SFH_RK_VERDICT && m_rec_tdata[SFH_REC_FV_LSB+47]) begin
          verdict_cycle.push_back(cycle);
          verdict_first.push_back(seq);
          verdict_count.push_back(m_rec_tdata[SFH_REC_FV_LSB+:16]);
        end
        if (kind == SFH_RK_SYM_COMMIT && !sym_commit_cycle.exists(symbol)) begin
          sym_commit_cycle[symbol] = cycle;
          sym_commit_seq[symbol] = seq;
        end
        if (kind == SFH_RK_LOST) begin
          if (lost_records == 0) begin
            lost_record_cycle  = cycle;
            lost_record_first  = seq;
            lost_record_length = m_rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W];
          end
          lost_records++;
        end
      end
    end

  task automatic wait_frames_built(input longint unsigned frames, input longint unsigned limit);
    longint unsigned deadline = cycle + limit;
    while (sfh_dpi_venue_frames() < frames && cycle < deadline) @(posedge clk);
    if (sfh_dpi_venue_frames() < frames)
      fail($sformatf("venue built fewer than %0d frames within %0d cycles", frames, limit));
  endtask

  // cycle of the last record of a range, zero when none has one
  function automatic longint unsigned last_record_of(input longint unsigned first,
                                                     input longint unsigned count);
    longint unsigned last = 0;
    for (longint unsigned s = first; s < first + count; s++)
      if (u_sb.record_cycle.exists(s) && u_sb.record_cycle[s] > last) last = u_sb.record_cycle[s];
    return last;
  endfunction

  // The model's hedge rule runs over the symbol's final records below the gap, which must give
  // the hedges seen before it, and then over the value at gate_seq, the symbol's last record when
  // its gate opens. The first hedge of the symbol after the gap must be the one predicted.
  task automatic check_gate_hedge(input string name, input int unsigned symbol,
                                  input longint unsigned gap_first, input longint unsigned gap_cycle,
                                  input longint unsigned gate_seq, input longint unsigned from_cycle,
                                  input longint signed limit);
    longint unsigned predicted_value[$];
    bit predicted_up[$];
    int unsigned observed = 0;
    int up;
    bit due, found = 1'b0, later = 1'b0;
    longint unsigned gate_value, hedge_value = 0, hedge_cycle = 0;
    longint signed delay;
    bit hedge_up = 1'b0;

    foreach (u_sb.entries[s])
      if (s < gap_first && u_sb.entries[s].symbol == symbol &&
          sfh_dpi_hedge(int'(symbol), u_sb.entries[s].value, up) != 0) begin
        predicted_value.push_back(u_sb.entries[s].value);
        predicted_up.push_back(up[0]);
      end
    foreach (u_sb.hedges[i])
      if (u_sb.hedges[i].symbol == symbol && u_sb.hedges[i].cycle < gap_cycle) begin
        if (observed >= predicted_value.size() || u_sb.hedges[i].value != predicted_value[observed] ||
            u_sb.hedges[i].up != predicted_up[observed])
          fail($sformatf("%s: hedge %0d of sym %0d before the gap differs from the model", name,
                         observed, symbol));
        observed++;
      end
    if (observed != predicted_value.size())
      fail($sformatf("%s: sym %0d hedged %0d times before the gap, the model %0d", name, symbol,
                     observed, predicted_value.size()));

    if (!u_sb.entries.exists(gate_seq) || u_sb.entries[gate_seq].symbol != symbol) begin
      fail($sformatf("%s: no final record of sym %0d at %0d", name, symbol, gate_seq));
      return;
    end
    gate_value = u_sb.entries[gate_seq].value;
    due = sfh_dpi_hedge(int'(symbol), gate_value, up) != 0;

    foreach (u_sb.hedges[i])
      if (!found && u_sb.hedges[i].symbol == symbol && u_sb.hedges[i].cycle >= gap_cycle) begin
        found = 1'b1;
        hedge_value = u_sb.hedges[i].value;
        hedge_cycle = u_sb.hedges[i].cycle;
        hedge_up = u_sb.hedges[i].up;
      end
    if (!due) begin
      $display("%s: sym %0d value %h at %0d is inside its band, no hedge due", name, symbol,
               gate_value, gate_seq);
      return;
    end
    if (!found) begin
      fail($sformatf("%s: sym %0d left its band at %0d (value %h) and never hedged", name, symbol,
                     gate_seq, gate_value));
      return;
    end

    // a newer decision replaces the pending one, so a later record's value is also right
    if (hedge_value != gate_value)
      foreach (u_sb.entries[s])
        if (s > gate_seq && u_sb.entries[s].symbol == symbol && u_sb.entries[s].value == hedge_value)
          later = 1'b1;
    if (hedge_value != gate_value && !later)
      fail($sformatf("%s: sym %0d hedged value %h, the model %h", name, symbol, hedge_value,
                     gate_value));
    else if (hedge_value == gate_value && hedge_up != up[0])
      fail($sformatf("%s: sym %0d hedge up %0d, the model %0d", name, symbol, hedge_up, up));

    delay = longint'(hedge_cycle) - longint'(from_cycle);
    $display("%s: sym %0d hedge value %h at cycle %0d, %0d cycles after cycle %0d, limit %0d",
             name, symbol, hedge_value, hedge_cycle, delay, from_cycle, limit);
    if (delay > limit)
      fail($sformatf("%s: sym %0d hedged %0d cycles after its gate opened, limit %0d", name, symbol,
                     delay, limit));
  endtask

  // random traffic on lines A and B with a hot set of four symbols
  task automatic test_random_skew();
    int unsigned hot_records = 0, records = 0;
    venue_directed(256, 1'b1);
    knob("hot_symbols", 4);
    knob("hot_share_ppm", 600000);
    knob("min_msgs", 4);
    knob("max_msgs", 24);
    knob("lag_b", 200);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    knob("drop_both_ppm", 10000);
    gap_ready_ppm = 900000;
    r_idle_ppm = 100000;
    u_agent.mode = AG_MIX;
    u_agent.delay_min = 100;
    u_agent.delay_max = 1500;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{6000, 2};
    bring_up();
    start_traffic();
    finish_run(600);
    foreach (u_sb.entries[s]) begin
      records++;
      if (u_sb.entries[s].symbol < 4) hot_records++;
    end
    $display("random_skew: %0d of %0d final message records on the four hot symbols, %0d requests",
             hot_records, records, u_sb.n_requests);
    if (hot_records * 2 < records) fail("the hot set got less than half of the messages");
    if (u_sb.n_requests == 0) fail("no gap was requested");
    require_kind(SFH_RK_COMMIT, "COMMIT");
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
  endtask

  // one symbol builds a long chain behind a real gap; after the fill the other symbols keep the line busy
  task automatic test_replay_rate_one_chain();
    int rc;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("side_only", 1);
    knob("min_msgs", 40);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{24'hFFFFFF, 0};
    u_agent.mode = AG_NEVER;
    watch_symbol = HOT_SYMBOL;
    bring_up();
    start_traffic();

    // the lost frame carries the hot symbol only, so no other symbol walks
    wait_frames_built(10, 10000);
    knob("hot_share_ppm", 1000000);
    wait_frames_built(11, 10000);
    knob("hot_share_ppm", 500000);
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    while (watch_speculative < ONE_CHAIN_ROWS + 100 && cycle < 200000) @(posedge clk);
    knob("hot_share_ppm", 0);
    $display("replay_rate_one_chain: %0d SPECULATIVE records of sym %0d behind the gap %0d+%0d",
             watch_speculative, HOT_SYMBOL, u_sb.request_first, u_sb.request_count);
    rc = sfh_dpi_venue_build_retx(u_sb.request_first, 32'(u_sb.request_count), 8);
    if (rc < 0) fail("venue cannot build the retransmission");
    finish_run(sfh_dpi_venue_frames() + 60);
    measure_replay_rate();
    if (u_sb.replay_records < ONE_CHAIN_ROWS)
      fail($sformatf("only %0d REPLAY records, the chain needs %0d", u_sb.replay_records,
                     ONE_CHAIN_ROWS));
    if (u_sb.first_replay_count != 1)
      fail($sformatf("%0d symbols walked, one chain was wanted", u_sb.first_replay_count));
  endtask

  // A symbol in every frame at full rate is in the fill and keeps getting live messages while it
  // walks. Once the walk has replayed the symbol's last row below a good cut-through frame before
  // that frame's VERDICT record, its SYM_COMMIT record must follow within twice the kept count plus
  // 40 cycles of that VERDICT record. Records are never stalled and no table write is made meanwhile.
  task automatic test_busy_symbol_walk();
    longint unsigned gap_first, gap_count, gap_cycle, commit_cycle, traffic_end, walk_rows = 0;
    longint unsigned last_below, caught_cycle = 0, caught_first = 0, caught_count = 0, frames_missed = 0;
    longint unsigned fill_record;
    longint signed finish = -1, walk_limit;
    bit caught = 1'b0;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    knob("band", 0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    watch_symbol = HOT_SYMBOL;
    bring_up();
    start_traffic();
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    gap_first = u_sb.request_first;
    gap_count = u_sb.request_count;
    gap_cycle = u_sb.request_cycle;
    sfh_dpi_venue_set_limit(200);
    while (!sfh_dpi_venue_idle()) @(posedge clk);
    traffic_end = cycle;
    finish_run(200);

    if (u_sb.commit_cycles.size() == 0 || watch_replay_cycle.size() == 0) begin
      fail($sformatf("no COMMIT record or no REPLAY record of sym %0d", HOT_SYMBOL));
      return;
    end
    commit_cycle = u_sb.commit_cycles[0];
    walk_rows = watch_replay_cycle.size();

    // the first good verdict whose frame the walk has caught up with
    foreach (verdict_cycle[v]) begin
      if (caught || verdict_cycle[v] < commit_cycle) continue;
      if (sym_commit_cycle.exists(HOT_SYMBOL) && verdict_cycle[v] > sym_commit_cycle[HOT_SYMBOL]) break;
      last_below = 0;
      foreach (u_sb.entries[s])
        if (s < verdict_first[v] && u_sb.entries[s].symbol == HOT_SYMBOL) last_below = s;
      if (watch_replay_cycle.exists(last_below) && watch_replay_cycle[last_below] < verdict_cycle[v]) begin
        caught = 1'b1;
        caught_cycle = verdict_cycle[v];
        caught_first = verdict_first[v];
        caught_count = verdict_count[v];
      end else frames_missed++;
    end
    if (sym_commit_cycle.exists(HOT_SYMBOL))
      finish = longint'(sym_commit_cycle[HOT_SYMBOL]) - longint'(caught_cycle);
    walk_limit = longint'(WALK_FINISH_PER_MESSAGE * caught_count + WALK_FINISH_SLACK);
    $display("busy_symbol_walk: gap %0d+%0d, COMMIT at %0d, %0d REPLAY records of sym %0d, %0d good verdicts before it caught up, traffic ends at %0d",
             gap_first, gap_count, commit_cycle, walk_rows, HOT_SYMBOL, frames_missed, traffic_end);
    if (!caught) begin
      fail($sformatf("sym %0d never replayed its last row below a cut-through frame before its VERDICT", HOT_SYMBOL));
      return;
    end
    if (!sym_commit_cycle.exists(HOT_SYMBOL)) begin
      fail($sformatf("sym %0d caught up at the VERDICT %0d+%0d (cycle %0d) and never turned clean",
                     HOT_SYMBOL, caught_first, caught_count, caught_cycle));
      return;
    end
    $display("busy_symbol_walk: caught up at the VERDICT %0d+%0d at cycle %0d, SYM_COMMIT at %0d, %0d cycles later, limit %0d",
             caught_first, caught_count, caught_cycle, sym_commit_cycle[HOT_SYMBOL], finish, walk_limit);
    if (finish > walk_limit)
      fail($sformatf("sym %0d SYM_COMMIT %0d cycles after the VERDICT %0d+%0d it caught up with, limit %0d",
                     HOT_SYMBOL, finish, caught_first, caught_count, walk_limit));
    fill_record = last_record_of(gap_first, gap_count);
    check_gate_hedge("busy_symbol_walk", HOT_SYMBOL, gap_first, gap_cycle, sym_commit_seq[HOT_SYMBOL],
                     sym_commit_cycle[HOT_SYMBOL] > fill_record ? sym_commit_cycle[HOT_SYMBOL] : fill_record,
                     PENDING_PER_SYMBOL * u_sb.symbols + PENDING_SLACK);
  endtask

  task automatic min_frames_venue();
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("max_msgs", 1);
    knob("max_payload", 64);
    knob("heartbeat_ppm", 200000);
    knob("vlan_ppm", 0);
  endtask

  // Index of the first frame from `from` on that carries a message. The venue is run dry up to
  // that frame and must be set up again before the test starts. A plan changes only the frames
  // after its own, so the frame found is the same in the real run.
  function automatic longint unsigned first_message_frame(input longint unsigned from);
    longint unsigned tdata, seq;
    byte unsigned tkeep;
    bit tvalid, tlast, tuser;
    sfh_dpi_venue_start();
    sfh_dpi_venue_set_limit(from);
    sfh_dpi_venue_line_beat(0, '1, tdata, tkeep, tvalid, tlast, tuser);
    for (longint unsigned f = from; f < from + 64; f++) begin
      seq = sfh_dpi_venue_next_seq();
      sfh_dpi_venue_set_limit(f + 1);
      sfh_dpi_venue_line_beat(0, '1, tdata, tkeep, tvalid, tlast, tuser);
      if (sfh_dpi_venue_frames() != f + 1) return 0;
      if (sfh_dpi_venue_next_seq() != seq) return f;
    end
    return 0;
  endfunction

  // line A at line rate in frames of one message or none, line B idle, one gap held for the
  // largest B-wait
  task automatic test_bwait_hold_min_frames();
    logic [31:0] value;
    int unsigned held = 0;
    longint signed delay = -1;
    longint unsigned drop_frame;

    // a heartbeat takes no sequence number, so its loss opens no gap
    min_frames_venue();
    drop_frame = first_message_frame(10);
    if (drop_frame == 0) begin
      fail("no frame with a message from frame 10 on");
      return;
    end
    min_frames_venue();
    plan(drop_frame, PLAN_DROP, 0);
    expect_tail = 1'b1;
    extra_addr = '{SFH_REG_BWAIT};
    extra_data = '{BWAIT_LARGEST};
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    start_traffic();
    finish_run(400);
    find_line_a_holes();
    if (hole_first.size() == 0 || u_sb.request_log.size() == 0) begin
      fail("the lost frame opened no gap");
      return;
    end
    delay = longint'(u_sb.request_log[0].cycle) - longint'(hole_beat[0]);
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 0 && u_sb.frames[i].first_beat >= hole_beat[0] &&
          u_sb.frames[i].first_beat < u_sb.request_log[0].cycle)
        held++;
    read_line_counter(0, SFH_LC_FIFO_OVF, value);
    $display("bwait_hold_min_frames: BWAIT %0d, request %0d cycles after the frame revealing the gap, %0d line A frames held, FIFO_OVF %0d",
             BWAIT_LARGEST, delay, held, value);
    if (delay < longint'(BWAIT_LARGEST)) fail($sformatf("gap requested %0d cycles into a B-wait of %0d", delay, BWAIT_LARGEST));
    if (delay > longint'(BWAIT_LARGEST + BWAIT_SLACK))
      fail($sformatf("gap requested %0d cycles after the frame revealing it, limit %0d", delay,
                     BWAIT_LARGEST + BWAIT_SLACK));
  endtask

  // A gap of three frames is answered in its middle third, so it splits. The upper part is answered
  // once it is requested again and the lower part never, so the lower part is declared lost. Both
  // parts count their life from the acceptance of the gap's first request.
  task automatic test_split_gap_lower_silent();
    logic [31:0] status;
    longint unsigned limit, wait_limit, deadline, split_beat = 0, upper_closed = 0, gap_accepted = 0;
    longint unsigned lower_first, lower_end, upper_first = 0, upper_offered = 0;
    int unsigned open_gaps, most_open = 0, upper_requests = 0, upper_attempt = 0;
    bit upper_seen = 1'b0;
    venue_directed(8, 1'b0);
    knob("min_msgs", 4);
    plan(10, PLAN_DROP, 0);
    plan(11, PLAN_DROP, 0);
    plan(12, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 3};
    gap_ready_ppm = 700000;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    u_agent.split_silent = 1'b1;
    u_agent.split_delay = 700;
    u_agent.split_upper_attempt = 1;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(400);
    limit = longint'(sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT)) * (sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT) + 1) + 64;

    // open gaps polled until the lower part is lost
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    deadline = cycle + 2 * limit;
    while (lost_records == 0 && cycle < deadline) begin
      apb_read(SFH_REG_STATUS, status);
      open_gaps = status[SFH_STATUS_OPEN_GAPS_LSB+:3];
      if (open_gaps > most_open) most_open = open_gaps;
      if (most_open >= 2 && open_gaps < most_open && upper_closed == 0) upper_closed = cycle;
    end
    finish_run(400);

    if (!u_agent.split_done) begin
      fail("the gap was too short to split");
      return;
    end
    lower_first = u_agent.split_first;
    lower_end   = u_agent.split_lower_end;
    wait_limit  = REQUEST_WAIT_FACTOR * (longest_stall + REQUEST_WAIT_STALL);
    foreach (u_sb.frames[i])
      if (split_beat == 0 && u_sb.frames[i].line == 2) split_beat = u_sb.frames[i].last_beat;
    foreach (request_trace[i]) begin
      if (request_trace[i].first == lower_first && request_trace[i].attempt == 0 && gap_accepted == 0)
        gap_accepted = request_trace[i].accepted;
      if (request_trace[i].first >= lower_end && request_trace[i].first < lower_first + u_agent.split_count) begin
        upper_requests++;
        if (!upper_seen) begin
          upper_seen = 1'b1;
          upper_first = request_trace[i].first;
          upper_offered = request_trace[i].offered;
          upper_attempt = request_trace[i].attempt;
        end
      end
    end
    foreach (request_trace[i])
      $display("split_gap_lower_silent: request entry %0d attempt %0d %0d+%0d offered %0d accepted %0d",
               request_trace[i].entry, request_trace[i].attempt, request_trace[i].first,
               request_trace[i].count, request_trace[i].offered, request_trace[i].accepted);
    $display("split_gap_lower_silent: gap %0d+%0d accepted at %0d, middle fill ends at beat %0d, lower %0d..%0d, upper from %0d (attempt %0d), %0d upper requests, longest stall %0d",
             lower_first, u_agent.split_count, gap_accepted, split_beat, lower_first, lower_end - 1,
             upper_first, upper_attempt, upper_requests, longest_stall);
    if (!upper_seen) begin
      fail("no request for the upper part of the split gap");
      return;
    end
    if (u_agent.split_upper_answers == 0) fail("the upper part was never requested again, so never answered");
    if (gap_accepted < split_beat && upper_attempt == 0)
      fail("the upper part of the split starts again at attempt 0");

    // the lower part is lost, the upper part closes, both within the limit of the gap
    if (lost_records != 1 || lost_record_first != lower_first || lost_record_length != lower_end - lower_first)
      fail($sformatf("%0d LOST records, the first %0d+%0d, the lower part is %0d+%0d", lost_records,
                     lost_record_first, lost_record_length, lower_first, lower_end - lower_first));
    $display("split_gap_lower_silent: lower part LOST record %0d cycles after the acceptance, limit %0d",
             lost_record_cycle - gap_accepted, limit);
    if (lost_records > 0 && lost_record_cycle - gap_accepted > limit)
      fail($sformatf("lower part declared lost %0d cycles after the gap's first acceptance, limit %0d",
                     lost_record_cycle - gap_accepted, limit));
    if (upper_closed == 0) fail("the open gap count never fell while the lower part was open");
    else begin
      $display("split_gap_lower_silent: upper part closed by cycle %0d, %0d cycles after the acceptance, limit %0d",
               upper_closed, upper_closed - gap_accepted, limit);
      if (upper_closed - gap_accepted > limit)
        fail($sformatf("upper part open %0d cycles after the gap's first acceptance, limit %0d",
                       upper_closed - gap_accepted, limit));
    end

    // a retry is accepted no earlier than the timeout and no later than the wait bound after it,
    // counted from the acceptance of the previous attempt of the same part or of the whole gap
    foreach (request_trace[i]) begin
      longint unsigned previous = 0, timeout = sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT);
      if (request_trace[i].attempt == 0) continue;
      for (int j = 0; j < i; j++)
        if (request_trace[j].attempt + 1 == request_trace[i].attempt &&
            request_trace[j].first <= request_trace[i].first &&
            request_trace[i].first + request_trace[i].count <= request_trace[j].first + request_trace[j].count)
          previous = request_trace[j].accepted;
      if (previous == 0) begin
        fail($sformatf("entry %0d attempt %0d for %0d+%0d follows no request of the attempt before",
                       request_trace[i].entry, request_trace[i].attempt, request_trace[i].first,
                       request_trace[i].count));
        continue;
      end
      if (request_trace[i].offered < previous + timeout ||
          request_trace[i].accepted > previous + timeout + wait_limit)
        fail($sformatf("entry %0d attempt %0d offered %0d and accepted %0d cycles after the attempt before, window %0d to %0d",
                       request_trace[i].entry, request_trace[i].attempt,
                       request_trace[i].offered - previous, request_trace[i].accepted - previous,
                       timeout, timeout + wait_limit));
    end
  endtask

  // A quiet symbol moves during the gap, so its hedge decision is suppressed and waits. It stays
  // out of the lost frame and gets no message after the gap, while the other symbols walk long
  // chains under full-rate traffic.
  task automatic test_pending_hedge_load();
    longint unsigned gap_first, gap_count, gap_cycle, fill_record;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("band", 0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 3000;
    u_agent.delay_max = 3000;
    watch_symbol = QUIET_SYMBOL;
    bring_up();
    start_traffic();

    wait_frames_built(10, 10000);
    knob("mute_symbol", QUIET_SYMBOL + 1);
    wait_frames_built(11, 10000);
    knob("mute_symbol", 0);
    wait_for("gap request", COUNT_REQUESTS, 1, 20000);
    gap_first = u_sb.request_first;
    gap_count = u_sb.request_count;
    gap_cycle = u_sb.request_cycle;
    while (watch_speculative < 3 && cycle < gap_cycle + 20000) @(posedge clk);
    knob("mute_symbol", QUIET_SYMBOL + 1);
    if (watch_speculative < 3) fail($sformatf("sym %0d got no post-gap message", QUIET_SYMBOL));
    finish_run(sfh_dpi_venue_frames() + 80);

    fill_record = last_record_of(gap_first, gap_count);
    $display("pending_hedge_load: gap %0d+%0d, last fill record at %0d, COMMIT at %0d, sym %0d last moved at %0d, %0d REPLAY records",
             gap_first, gap_count, fill_record,
             u_sb.commit_cycles.size() > 0 ? u_sb.commit_cycles[0] : 0, QUIET_SYMBOL, watch_last_seq,
             u_sb.replay_records);
    for (longint unsigned s = gap_first; s < gap_first + gap_count; s++)
      if (u_sb.entries.exists(s) && u_sb.entries[s].symbol == QUIET_SYMBOL)
        fail($sformatf("sym %0d is in the fill at %0d", QUIET_SYMBOL, s));
    foreach (u_sb.entries[s])
      if (s > watch_last_seq && u_sb.entries[s].symbol == QUIET_SYMBOL)
        fail($sformatf("sym %0d has a record at %0d after its last post-gap message", QUIET_SYMBOL, s));
    if (fill_record == 0 || u_sb.replay_records == 0 || u_sb.commit_cycles.size() == 0) begin
      fail("no fill record or no walk to load the hedge gate");
      return;
    end
    check_gate_hedge("pending_hedge_load", QUIET_SYMBOL, gap_first, gap_cycle, watch_last_seq,
                     u_sb.commit_cycles[0] > fill_record ? u_sb.commit_cycles[0] : fill_record,
                     PENDING_PER_SYMBOL * u_sb.symbols + PENDING_SLACK);
  endtask

  `SFH_TOP_TEST(random_skew)
  `SFH_TOP_TEST(replay_rate_one_chain)
  `SFH_TOP_TEST(busy_symbol_walk)
  `SFH_TOP_TEST(bwait_hold_min_frames)
  `SFH_TOP_TEST(split_gap_lower_silent)
  `SFH_TOP_TEST(pending_hedge_load)

  // line B fills behind a closing walk
  localparam int unsigned CLOSE_LAG = 390;
  localparam int unsigned CLOSE_ROUNDS = 4;
  localparam int unsigned CLOSE_ROUND_FRAMES = 100;

  longint unsigned hot_commit_cycles[$];

  always @(posedge clk)
    if (monitors_on && m_rec_tvalid && m_rec_tready &&
        m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_SYM_COMMIT &&
        m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W] == HOT_SYMBOL)
      hot_commit_cycles.push_back(cycle);

  // after each real gap, two adjacent frames lost on line A every six frames
  task automatic close_rounds_run(input int unsigned lag);
    venue_directed(8, 1'b1);
    knob("lag_b", lag);
    knob("max_payload", 1400);
    knob("min_msgs", 2);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 500000);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    knob("loss_exclusive", 1);
    plan_frame.delete();
    plan_kind.delete();
    plan_corrupt.delete();
    for (int r = 0; r < CLOSE_ROUNDS; r++) begin
      int unsigned base = 10 + r * CLOSE_ROUND_FRAMES;
      plan(base, PLAN_DROP, 0);
      for (int unsigned f = base + 8; f < base + 56; f += 6) begin
        plan(f, PLAN_B_ONLY, 0);
        plan(f + 1, PLAN_B_ONLY, 0);
      end
    end
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    hot_commit_cycles.delete();
    bring_up();
    start_traffic();
    finish_run(10 + CLOSE_ROUNDS * CLOSE_ROUND_FRAMES);
  endtask

  // A line A hole counts when good line B frames alone carry it. Its suppression starts at the
  // first beat of the line A frame that revealed it, or at the COMMIT record that closed a
  // requested gap below it when that comes later, because the gate is shut for that gap until
  // then. It ends at the last record among the messages of the hole that have no REPLAY record.
  // A replayed message was stored while the commit point was still below it, so an older gap was
  // being recovered, and the state of its symbol holds its hedge until the walk or the scan ends. A
  // hole is behind a walk when a walk of the hot symbol ends between the first and the last
  // record of the hole and a message of the hot symbol in the hole is recorded after that end.
  task automatic measure_close_holes(input string phase, input int unsigned lag,
                                     output int unsigned behind);
    longint signed worst = -1, worst_behind = -1;
    longint unsigned worst_seq = 0;
    int unsigned measured = 0, replayed = 0;
    behind = 0;
    find_line_a_holes();
    foreach (hole_first[h]) begin
      longint unsigned first_record = 0, last_record = 0, last_direct = 0, start = hole_beat[h];
      longint signed sup;
      bit by_b = 1'b1, walked = 1'b0;
      for (longint unsigned q = hole_first[h]; q < hole_end[h] && by_b; q++) begin
        bit on_b = 1'b0;
        foreach (u_sb.frames[i])
          if (u_sb.frames[i].verdict == 0 && u_sb.frames[i].first <= q &&
              q < u_sb.frames[i].first + u_sb.frames[i].count) begin
            if (u_sb.frames[i].line == 1) on_b = 1'b1;
            else by_b = 1'b0;
          end
        if (!on_b) by_b = 1'b0;
      end
      if (!by_b) continue;
      for (longint unsigned q = hole_first[h]; q < hole_end[h]; q++)
        if (u_sb.record_cycle.exists(q)) begin
          if (first_record == 0 || u_sb.record_cycle[q] < first_record) first_record = u_sb.record_cycle[q];
          if (u_sb.record_cycle[q] > last_record) last_record = u_sb.record_cycle[q];
          if (u_sb.entries.exists(q) && u_sb.entries[q].kind != SFH_RK_MSG_REPLAY &&
              u_sb.record_cycle[q] > last_direct)
            last_direct = u_sb.record_cycle[q];
        end
      if (last_record == 0) continue;
      if (last_direct == 0) begin
        replayed++;
        continue;
      end
      foreach (u_sb.closed_gaps[g])
        if (!u_sb.closed_gaps[g].lost && u_sb.closed_gaps[g].first < hole_first[h] &&
            u_sb.closed_gaps[g].closed > start)
          start = u_sb.closed_gaps[g].closed;
      foreach (hot_commit_cycles[i])
        if (hot_commit_cycles[i] > first_record && hot_commit_cycles[i] < last_record)
          for (longint unsigned q = hole_first[h]; q < hole_end[h]; q++)
            if (u_sb.entries.exists(q) && u_sb.entries[q].symbol == HOT_SYMBOL &&
                u_sb.record_cycle[q] > hot_commit_cycles[i])
              walked = 1'b1;
      sup = longint'(last_direct) - longint'(start);
      if (sup < 0) sup = 0;
      measured++;
      if (walked) begin
        behind++;
        if (sup > worst_behind) worst_behind = sup;
      end
      if (sup > worst) begin
        worst = sup;
        worst_seq = hole_first[h];
      end
      if (walked || sup > longint'(lag + SUPPRESSION_SLACK) || start != hole_beat[h] ||
          last_direct != last_record)
        $display("%s: hole %0d+%0d revealed at %0d, charged from %0d, records %0d to %0d, last not replayed %0d, suppression %0d%s",
                 phase, hole_first[h], hole_end[h] - hole_first[h], hole_beat[h], start, first_record,
                 last_record, last_direct, sup, walked ? ", behind a walk" : "");
    end
    $display("%s: %0d holes filled by line B, %0d more applied only by replay, %0d behind a walk of sym %0d, %0d walks ended, worst %0d cycles at seq %0d (%0d behind a walk), lag %0d, limit %0d",
             phase, measured, replayed, behind, HOT_SYMBOL, hot_commit_cycles.size(), worst, worst_seq,
             worst_behind, lag, lag + SUPPRESSION_SLACK);
    if (measured == 0) fail($sformatf("%s: no line A hole filled by line B", phase));
    else if (worst > longint'(lag + SUPPRESSION_SLACK))
      fail($sformatf("%s: hedge suppression %0d cycles for the hole at seq %0d, limit lag %0d plus %0d",
                     phase, worst, worst_seq, lag, SUPPRESSION_SLACK));
  endtask

  task automatic test_lineb_fill_behind_close();
    int unsigned behind;
    close_rounds_run(CLOSE_LAG);
    measure_close_holes("lineb_fill_behind_close", CLOSE_LAG, behind);
    if (behind == 0)
      fail($sformatf("no hole filled by line B was recorded across the end of a walk of sym %0d", HOT_SYMBOL));
  endtask

  // A close that starts at the end of the frame before a hole can still run when a short-lagged
  // line B copy of the hole arrives.
  task automatic test_lineb_fill_close_short_lag();
    int unsigned lags[3] = '{20, 60, 120};
    int unsigned behind, total = 0;
    foreach (lags[k]) begin
      close_rounds_run(lags[k]);
      measure_close_holes($sformatf("lineb_fill_close_short_lag lag %0d", lags[k]), lags[k], behind);
      keep_phase_errors($sformatf("lag %0d", lags[k]));
      total += behind;
    end
    if (total == 0)
      fail($sformatf("no hole filled by line B was recorded across the end of a walk of sym %0d", HOT_SYMBOL));
  endtask

  `SFH_TOP_TEST(lineb_fill_behind_close)
  `SFH_TOP_TEST(lineb_fill_close_short_lag)
