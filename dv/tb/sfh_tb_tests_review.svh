  // review rows: the last sequence number, latency after a hold, a full locator table
  localparam longint unsigned LAST_NUMBER = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int unsigned TOP_SYMBOL = 7;

  // DR-42: a stale symbol restored as of 2^64 - 1, whose later messages only consume their numbers
  task automatic test_dr42_snapshot_last_number();
    logic [31:0] lo, hi, status, late_before, late_after;
    longint unsigned as_of, deadline, restored = 0;
    int unsigned later = 0, top_records = 0;
    gap_setup(8, 10);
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

    // the other symbols are restored as of the line, so they keep committing
    as_of = line_end() - 1;
    snapshot(0, TOP_SYMBOL, as_of, 3);
    deadline = cycle + 5000;
    while (u_sb.kind_count[SFH_RK_RESTORE] < TOP_SYMBOL && cycle < deadline) @(posedge clk);
    repeat (200) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    apb_read(SFH_REG_STATUS, status);
    if (status[SFH_STATUS_GAP_ACTIVE] || status[SFH_STATUS_OPEN_GAPS_LSB+:3] != 0)
      fail("a gap is open before the snapshot as of the last sequence number");

    read_block_counter(SFH_BC_LATE_SNAPS, late_before);
    snapshot(TOP_SYMBOL, 1, LAST_NUMBER, 1);
    deadline = cycle + 5000;
    while (u_sb.kind_count[SFH_RK_RESTORE] < TOP_SYMBOL + 1 && cycle < deadline) @(posedge clk);
    repeat (200) @(posedge clk);
    read_block_counter(SFH_BC_LATE_SNAPS, late_after);
    $display("dr42_snapshot_last_number: EXPECTED %0d, snapshot of sym %0d as of %0d, LATE_SNAPS %0d then %0d",
             {hi, lo}, TOP_SYMBOL, LAST_NUMBER, late_before, late_after);
    if (late_after != late_before)
      fail($sformatf("the snapshot as of %0d was counted late", LAST_NUMBER));

    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    finish_run(400);

    require_restores(TOP_SYMBOL + 1);
    if (u_sb.restore_seq.exists(TOP_SYMBOL)) restored = u_sb.restore_seq[TOP_SYMBOL];
    if (restored != LAST_NUMBER)
      fail($sformatf("sym %0d restored as of %0d, the snapshot is as of %0d", TOP_SYMBOL, restored,
                     LAST_NUMBER));
    foreach (u_sb.entries[s])
      if (s > as_of) begin
        if (u_sb.entries[s].symbol == TOP_SYMBOL) top_records++;
        else later++;
      end
    $display("dr42_snapshot_last_number: %0d records of other symbols after the snapshots, %0d of sym %0d, its last message at %0d",
             later, top_records, TOP_SYMBOL, sfh_dpi_last_offered(TOP_SYMBOL));
    if (sfh_dpi_last_offered(TOP_SYMBOL) <= {hi, lo})
      fail($sformatf("sym %0d got no message after its restore", TOP_SYMBOL));
    if (top_records != 0)
      fail($sformatf("%0d records of sym %0d at or below its restore point", top_records, TOP_SYMBOL));
    if (later == 0) fail("no record of another symbol after the restore");
  endtask

  // DR-11: line A at full rate loses frames that line B, lagging less than BWAIT, delivers in
  // B-wait. From the frame beyond each loss, latency must not grow from frame to frame until a
  // frame meets the target, and every frame after it must meet it until the next loss.
  localparam int unsigned HOLD_LAG = 300;
  localparam int unsigned HOLD_LOSSES = 5;
  localparam int unsigned HOLD_SPACING = 40;
  localparam int unsigned HOLD_BINS = 8;

  task automatic test_bwait_hold_latency();
    longint unsigned a_first[$], a_beat[$], a_latency[$];
    int unsigned missing = 0, measured = 0;
    longint unsigned worst_after = 0;
    longint unsigned first_latencies[HOLD_BINS];
    venue_directed(16, 1'b1);
    knob("lag_b", HOLD_LAG);
    knob("idle_ppm", 0);
    knob("max_msgs", 16);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    for (int k = 0; k < HOLD_LOSSES; k++) plan(20 + HOLD_SPACING * k, PLAN_B_ONLY, 0);
    expect_tail = 1'b1;
    bring_up();
    start_traffic();
    finish_run(20 + HOLD_SPACING * HOLD_LOSSES + 20);

    // line A frames in arrival order with the latency of their first message
    foreach (u_sb.frames[i]) begin
      if (u_sb.frames[i].line != 0 || u_sb.frames[i].verdict != 0 || u_sb.frames[i].count == 0)
        continue;
      if (!u_sb.record_cycle.exists(u_sb.frames[i].first)) begin
        missing++;
        continue;
      end
      a_first.push_back(u_sb.frames[i].first);
      a_beat.push_back(u_sb.frames[i].first_beat);
      a_latency.push_back(u_sb.record_cycle[u_sb.frames[i].first] - u_sb.frames[i].first_beat);
    end
    if (missing != 0) fail($sformatf("%0d line A frames without a record for their first message", missing));
    if (u_sb.n_requests != 0)
      fail($sformatf("%0d gap requests, so a loss was not filled in B-wait", u_sb.n_requests));

    find_line_a_holes();
    if (hole_first.size() != HOLD_LOSSES)
      fail($sformatf("%0d line A losses seen, %0d planned", hole_first.size(), HOLD_LOSSES));
    foreach (hole_first[h]) begin
      longint unsigned closed = 0, next_beat = ~64'd0;
      int start = -1, cleared = -1, held = 0;
      for (longint unsigned q = hole_first[h]; q < hole_end[h]; q++)
        if (u_sb.record_cycle.exists(q) && u_sb.record_cycle[q] > closed) closed = u_sb.record_cycle[q];
      if (h + 1 < hole_first.size()) next_beat = hole_beat[h+1];
      foreach (a_beat[i])
        if (start < 0 && a_beat[i] >= hole_beat[h]) start = i;
      if (closed == 0 || start < 0) begin
        fail($sformatf("loss at seq %0d: no record of the missing range or no frame beyond it", hole_first[h]));
        continue;
      end
      foreach (first_latencies[b]) first_latencies[b] = 0;
      for (int i = start; i < a_beat.size() && a_beat[i] < next_beat; i++) begin
        if (a_beat[i] < closed) held++;
        if (i - start < HOLD_BINS) first_latencies[i-start] = a_latency[i];
        if (cleared < 0) begin
          if (i > start && a_latency[i] > a_latency[i-1])
            fail($sformatf("loss at seq %0d: frame %0d latency %0d cycles after %0d of the frame before it",
                           hole_first[h], a_first[i], a_latency[i], a_latency[i-1]));
          if (a_latency[i] <= LATENCY_LIMIT) cleared = i;
        end else begin
          if (a_latency[i] > worst_after) worst_after = a_latency[i];
          if (a_latency[i] > LATENCY_LIMIT)
            fail($sformatf("loss at seq %0d: frame %0d latency %0d cycles after the backlog cleared, limit %0d",
                           hole_first[h], a_first[i], a_latency[i], LATENCY_LIMIT));
        end
      end
      $display("bwait_hold_latency: loss at seq %0d, frame beyond it at %0d, closed at %0d, %0d frames held, first %0d latencies %p",
               hole_first[h], hole_beat[h], closed, held, HOLD_BINS, first_latencies);
      if (held < 2) fail($sformatf("loss at seq %0d held %0d frames", hole_first[h], held));
      if (cleared < 0) begin
        fail($sformatf("loss at seq %0d: no frame met %0d cycles before the next loss", hole_first[h],
                       LATENCY_LIMIT));
        continue;
      end
      $display("bwait_hold_latency: loss at seq %0d, backlog cleared at the frame %0d after the one beyond the loss, its first beat %0d cycles after the close",
               hole_first[h], cleared - start, longint'(a_beat[cleared]) - longint'(closed));
      measured++;
    end
    $display("bwait_hold_latency: %0d losses measured, worst latency after the backlog cleared %0d cycles, limit %0d",
             measured, worst_after, LATENCY_LIMIT);
  endtask

  // DR-16: every locator placed at load 1.0, the stash filled, moves and rewrites under traffic,
  // then a lookup of every locator at its final place
  localparam longint unsigned FULL_LOAD_CYCLES = 120000;

  function automatic int unsigned looked_up_since(input longint unsigned since);
    int unsigned n = 0;
    foreach (u_sb.last_final_seq[s])
      if (u_sb.record_cycle.exists(u_sb.last_final_seq[s]) && u_sb.record_cycle[u_sb.last_final_seq[s]] > since)
        n++;
    return n;
  endfunction

  task automatic fill_stash(inout int moves);
    foreach (stash_owner[e])
      if (stash_owner[e] < 0) begin
        int s;
        do s = $urandom_range(LOC_SYMBOLS - 1); while (loc_index[s][23]);
        move_locator(s, stash_index(e));
        moves++;
      end
  endtask

  task automatic test_locator_full_load();
    int held, placed_in_stash, moves = 0, rewrites = 0;
    bit moved;
    longint unsigned last_write, deadline;
    venue_directed(LOC_SYMBOLS, 1'b0);
    knob("symbol_walk", 1);
    knob("idle_ppm", 0);
    knob("max_msgs", 16);
    knob("unknown_loc_ppm", 5000);
    knob("calm_time", 1);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    max_cycles = 2000000;
    assert_reset();
    repeat (8) @(posedge clk);
    release_reset();
    sfh_dpi_venue_start();
    wait_sweep();
    configure_held_locators(held);
    u_sb.req_timeout = sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT);
    u_sb.retry_limit = sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT);
    if (held != LOC_SYMBOLS) fail($sformatf("venue placed %0d of %0d locators", held, LOC_SYMBOLS));
    for (int s = 0; s < LOC_SYMBOLS; s++) begin
      loc_write(loc_key[s], 32'h8000_0000 | 32'(s), loc_index[s]);
      occupy(loc_index[s], s);
    end
    placed_in_stash = LOC_STASH - stash_free();
    if (misplaced() != 0) fail($sformatf("%0d locators lie outside their candidate sets", misplaced()));
    $display("locator_full_load: %0d locators written by cycle %0d, %0d of them in the stash",
             LOC_SYMBOLS, cycle, placed_in_stash);
    start_traffic();
    repeat (2000) @(posedge clk);

    // stash filled, relocations that empty part of it, filled again, then every stash entry rewritten
    fill_stash(moves);
    for (int tries = 0; tries < 4 * LOC_MOVES && moves < 2 * LOC_MOVES; tries++) begin
      relocate_one(-1, moved);
      moves += moved;
      repeat ($urandom_range(20)) @(posedge clk);
    end
    fill_stash(moves);
    foreach (stash_owner[e]) begin
      loc_write(loc_key[stash_owner[e]], 32'h8000_0000 | 32'(stash_owner[e]), stash_index(e));
      rewrites++;
    end
    for (int k = 0; k < LOC_REWRITES; k++) begin
      int s = $urandom_range(LOC_SYMBOLS - 1);
      loc_write(loc_key[s], 32'h8000_0000 | 32'(s), loc_index[s]);
      rewrites++;
    end
    last_write = cycle;
    if (misplaced() != 0) fail($sformatf("%0d locators moved outside their candidate sets", misplaced()));
    if (stash_free() != 0) fail($sformatf("%0d stash entries free after the last move", stash_free()));
    $display("locator_full_load: %0d moves and %0d rewrites done by cycle %0d, stash holds %0d",
             moves, rewrites, last_write, LOC_STASH - stash_free());

    // every locator looked up at its final place
    deadline = cycle + FULL_LOAD_CYCLES;
    while (looked_up_since(last_write) < LOC_SYMBOLS && cycle < deadline) repeat (512) @(posedge clk);
    finish_run(sfh_dpi_venue_frames() + 20);
    $display("locator_full_load: %0d symbols with a record after the last table write",
             looked_up_since(last_write));
    if (looked_up_since(last_write) != LOC_SYMBOLS)
      fail($sformatf("only %0d of %0d symbols have a record after the last table write",
                     looked_up_since(last_write), LOC_SYMBOLS));
  endtask

  `SFH_TOP_TEST(dr42_snapshot_last_number)
  `SFH_TOP_TEST(bwait_hold_latency)
  `SFH_TOP_TEST(locator_full_load)
