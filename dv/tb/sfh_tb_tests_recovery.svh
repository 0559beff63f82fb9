  // snapshots, stale symbols, and the builds without speculation or line B

  // one past the highest sequence number of the good line frames offered so far
  function automatic longint unsigned line_end();
    longint unsigned last = 0;
    foreach (u_sb.frames[i])
    if (u_sb.frames[i].line != 2 && u_sb.frames[i].verdict == 0 && u_sb.frames[i].count != 0 &&
        u_sb.frames[i].first + u_sb.frames[i].count > last)
      last = u_sb.frames[i].first + u_sb.frames[i].count;
    return last;
  endfunction

  function automatic longint unsigned lost_last(input int k);
    return u_sb.lost_log[k].first + u_sb.lost_log[k].length - 1;
  endfunction

  task automatic snapshot(input int first_symbol, input int n, input longint unsigned as_of,
                          input int per_frame);
    if (sfh_dpi_venue_build_snapshot(first_symbol, n, as_of, per_frame) < 0)
      fail($sformatf("venue cannot build a snapshot of sym %0d+%0d as of %0d", first_symbol, n, as_of));
  endtask

  task automatic retransmit(input longint unsigned first, input longint unsigned count,
                            input int max_msgs);
    if (sfh_dpi_venue_build_retx(first, 32'(count), max_msgs) < 0)
      fail($sformatf("venue cannot build the retransmission %0d+%0d", first, count));
  endtask

  // the lines stop until every frame built so far has been delivered
  task automatic pause_lines(input int unsigned settle);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    while (!sfh_dpi_venue_idle()) @(posedge clk);
    repeat (settle) @(posedge clk);
  endtask

  // A restored symbol is not clean before the scan has applied what it logged while stale, so its
  // gate stays shut from the RESTORE record to the record of its last message offered by now.
  // Only valid when every frame offered has been delivered, or a gap is open at the restore.
  function automatic void shut_restoring(input int first_symbol, input int n);
    for (int y = first_symbol; y < first_symbol + n; y++) begin
      longint unsigned last = sfh_dpi_last_offered(y);
      if (last != 0) u_sb.shut_until[y] = last;
    end
  endfunction

  task automatic require_restores(input int unsigned count);
    if (u_sb.kind_count[SFH_RK_RESTORE] != count)
      fail($sformatf("%0d RESTORE records, %0d expected", u_sb.kind_count[SFH_RK_RESTORE], count));
  endtask

  // line A only, the first loss never answered and declared lost
  task automatic stale_setup(input int unsigned timeout, input int unsigned retries);
    gap_setup(8, 10);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{timeout, retries};
    check_late_counts = 1'b1;
  endtask

  // DR-05: the stale symbols keep receiving live messages, then snapshots older than them arrive
  task automatic test_dr05_snapshot_after_live();
    longint unsigned last_lost, end_seq, n_low, n_high;
    int unsigned behind = 0;
    stale_setup(2000, 1);
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(400);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (1500) @(posedge clk);
    pause_lines(300);
    last_lost = lost_last(0);
    end_seq = line_end();
    n_low = last_lost;
    n_high = end_seq > last_lost + 200 ? end_seq - 200 : last_lost;
    $display("dr05: lost up to %0d, delivered up to %0d, snapshots as of %0d and %0d", last_lost,
             end_seq - 1, n_low, n_high);

    // one below the end of the lost interval is late, the end itself restores
    snapshot(0, 2, last_lost - 1, 2);
    shut_restoring(0, 8);
    snapshot(0, 4, n_low, 3);
    snapshot(4, 4, n_high, 3);
    for (int y = 0; y < 8; y++)
    if (u_sb.shut_until.exists(y) && u_sb.shut_until[y] > (y < 4 ? n_low : n_high)) behind++;
    finish_run(400);
    require_restores(8);
    if (behind == 0) fail("no restored symbol had live messages above its snapshot");
  endtask

  // DR-10: restores while a gap is open, then the gap fills and the clean symbols flip
  task automatic test_dr10_restore_in_gap();
    longint unsigned gap_first, request_at;
    stale_setup(2000, 1);
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.slow_delay = 1500;
    u_agent.script_sizes.push_back(1);
    u_agent.script_sizes.push_back(1);
    u_agent.script_order.push_back(0);
    u_agent.script_order.push_back(0);
    u_agent.script_styles.push_back(AS_NEVER);
    u_agent.script_styles.push_back(AS_SLOW);
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(500);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);
    snapshot(0, 6, line_end() - 1, 3);
    repeat (600) @(posedge clk);

    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("second gap request", COUNT_REQUESTS, 2, 20000);
    gap_first = u_sb.request_first;
    request_at = u_sb.request_cycle;
    repeat (300) @(posedge clk);
    shut_restoring(6, 2);
    snapshot(6, 1, gap_first - 1, 1);
    snapshot(7, 1, line_end() - 1, 1);
    finish_run(500);

    require_restores(8);
    require_kind(SFH_RK_MSG_SPECULATIVE, "SPECULATIVE");
    require_kind(SFH_RK_COMMIT, "COMMIT");
    if (u_sb.restore_cycles.size() == 8 && u_sb.commit_cycles.size() > 0 &&
        (u_sb.restore_cycles[6] < request_at || u_sb.restore_cycles[7] > u_sb.commit_cycles[0]))
      fail($sformatf("restores at %0d and %0d not inside the gap from %0d to the COMMIT at %0d",
                     u_sb.restore_cycles[6], u_sb.restore_cycles[7], request_at, u_sb.commit_cycles[0]));
  endtask

  // a fill of an open gap and a late fill between the frames of one snapshot
  task automatic test_retrans_mid_snapshot();
    longint unsigned gap_first, gap_count, n;
    int late_fills, late_snaps, restores_due, undecided;
    stale_setup(3000, 0);
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(400);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("second gap request", COUNT_REQUESTS, 2, 20000);
    gap_first = u_sb.request_first;
    gap_count = u_sb.request_count;
    repeat (200) @(posedge clk);

    n = gap_first - 1;
    snapshot(0, 4, n, 2);
    retransmit(gap_first, gap_count, 2);
    retransmit(u_sb.lost_log[0].first, u_sb.lost_log[0].length, 100);
    snapshot(4, 4, n, 2);
    finish_run(400);

    require_restores(8);
    require_kind(SFH_RK_COMMIT, "COMMIT");
    sfh_dpi_recovery_counts(late_fills, late_snaps, restores_due, undecided);
    if (late_fills == 0) fail("the retransmission of the lost interval was not a late fill");
  endtask

  // DR-18 and the gaps lost out of order: snapshots below the highest lost number are late
  task automatic test_snapshot_before_loss();
    longint unsigned first_end, second_first, n, early_first, late_first;
    int unsigned restores;
    stale_setup(3000, 0);
    plan(16, PLAN_DROP, 0);
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.script_sizes.push_back(2);
    u_agent.script_order.push_back(0);
    u_agent.script_order.push_back(1);
    u_agent.script_styles.push_back(AS_FULL);
    u_agent.script_styles.push_back(AS_NEVER);
    for (int r = 0; r < 2; r++) begin
      u_agent.script_sizes.push_back(1);
      u_agent.script_order.push_back(0);
      u_agent.script_styles.push_back(AS_NEVER);
    end
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(600);

    // the earlier gap fills, the later one is lost, and a snapshot between them is late
    wait_for("LOST record", COUNT_LOST, 1, 40000);
    if (u_sb.request_log.size() < 2) begin
      fail("two gaps were not requested");
      finish_run(600);
      return;
    end
    first_end = u_sb.request_log[0].first + u_sb.request_log[0].count;
    second_first = u_sb.request_log[1].first;
    repeat (300) @(posedge clk);
    n = (first_end + second_first) / 2;
    $display("snapshot_before_loss: gap %0d filled, gap %0d lost, snapshot as of %0d", first_end - 1,
             second_first, n);
    snapshot(0, 8, n, 3);
    repeat (600) @(posedge clk);
    if (u_sb.kind_count[SFH_RK_RESTORE] != 0) fail("a snapshot below the lost interval restored");
    snapshot(0, 8, line_end() - 1, 3);
    repeat (800) @(posedge clk);
    restores = u_sb.kind_count[SFH_RK_RESTORE];

    // The later gap must be lost first. Its request is taken with a shorter timeout than the
    // earlier one's, which the request timer loads at acceptance.
    apb_write(SFH_REG_REQ_TIMEOUT, 12000);
    u_sb.req_timeout = 12000;
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("third gap request", COUNT_REQUESTS, 3, 20000);
    early_first = u_sb.request_first;
    repeat (20) @(posedge clk);
    apb_write(SFH_REG_REQ_TIMEOUT, 1500);
    u_sb.req_timeout = 1500;
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("fourth gap request", COUNT_REQUESTS, 4, 20000);
    late_first = u_sb.request_first;
    wait_for("LOST record of the later gap", COUNT_LOST, 2, 20000);
    wait_for("LOST record of the earlier gap", COUNT_LOST, 3, 20000);
    if (u_sb.lost_log.size() == 3 &&
        (u_sb.lost_log[1].first != late_first || u_sb.lost_log[2].first != early_first))
      fail($sformatf("gaps %0d and %0d were lost as %0d then %0d, the later one must go first",
                     early_first, late_first, u_sb.lost_log[1].first, u_sb.lost_log[2].first));

    // at the end of the interval reported last, below the highest lost number
    repeat (300) @(posedge clk);
    if (u_sb.lost_log.size() == 3) begin
      n = lost_last(2);
      $display("snapshot_before_loss: lost %0d then %0d, snapshot as of %0d", late_first,
               early_first, n);
      snapshot(0, 8, n, 3);
      repeat (600) @(posedge clk);
      if (u_sb.kind_count[SFH_RK_RESTORE] != restores)
        fail("a snapshot below the highest lost number restored");
      snapshot(0, 8, line_end() - 1, 3);
    end
    finish_run(600);
    require_restores(16);
  endtask

  // DR-20 and the skipped rows: fills and logged rows at or below a restore point change nothing
  task automatic test_fill_below_snapshot();
    longint unsigned gap_first;
    stale_setup(3000, 0);
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.slow_delay = 1200;
    for (int r = 0; r < 3; r++) begin
      u_agent.script_sizes.push_back(1);
      u_agent.script_order.push_back(0);
    end
    u_agent.script_styles.push_back(AS_NEVER);
    u_agent.script_styles.push_back(AS_SLOW);
    u_agent.script_styles.push_back(AS_NEVER);
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(600);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);

    // restores below and beyond an open gap, then a second gap, then the fill of the first
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("second gap request", COUNT_REQUESTS, 2, 20000);
    gap_first = u_sb.request_first;
    repeat (100) @(posedge clk);
    snapshot(0, 4, gap_first - 1, 2);
    snapshot(4, 2, line_end() - 1, 2);
    sfh_dpi_venue_plan(sfh_dpi_venue_frames() + 2, PLAN_DROP, 0);
    wait_for("third gap request", COUNT_REQUESTS, 3, 20000);
    wait_for("LOST record of the third gap", COUNT_LOST, 2, 20000);
    if (u_sb.commit_cycles.size() != 0) fail("a COMMIT record before the third gap was lost");
    if (u_sb.lost_log.size() == 2 && u_sb.lost_log[1].first != u_sb.request_first)
      fail($sformatf("LOST at %0d, the third gap starts at %0d", u_sb.lost_log[1].first, u_sb.request_first));

    // restored again as of a number above every row they logged
    repeat (300) @(posedge clk);
    snapshot(0, 4, line_end() - 1, 2);
    finish_run(600);
    require_restores(10);
  endtask

  // use case 3 acceptance: gaps lost, late fills, late and ignored snapshots, stale symbols silent
  bit give_up_running;

  task automatic give_up_snapshots();
    int unsigned seen = 0;
    while (give_up_running) begin
      @(posedge clk);
      if (u_sb.lost_log.size() == seen) continue;
      seen = u_sb.lost_log.size();
      repeat (300) @(posedge clk);
      snapshot(0, 8, u_sb.lost_log[seen-1].first - 1, 4);
      snapshot(0, 24, line_end() - 1, 3);
      snapshot(8, 4, line_end() - 1, 2);
    end
  endtask

  task automatic test_give_up_cleanly();
    answer_style_e styles[5] = '{AS_NEVER, AS_LATE, AS_FULL, AS_PARTIAL_SILENT, AS_LATE};
    logic [31:0] value;
    venue_directed(32, 1'b1);
    knob("lag_b", 100);
    knob("max_msgs", 16);
    knob("heartbeat_ppm", 0);
    knob("loss_a_ppm", 5000);
    knob("loss_b_ppm", 5000);
    knob("loss_exclusive", 1);
    foreach (styles[k]) begin
      plan(20 + 120 * k, PLAN_DROP, 0);
      u_agent.script_sizes.push_back(1);
      u_agent.script_order.push_back(0);
      u_agent.script_styles.push_back(styles[k]);
    end
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{300, 2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(640);

    // a snapshot for symbols that are not stale is ignored
    repeat (400) @(posedge clk);
    snapshot(0, 4, line_end() - 1, 4);
    give_up_running = 1'b1;
    fork
      give_up_snapshots();
    join_none
    wait_for("fourth LOST record", COUNT_LOST, 4, 200000);
    repeat (2000) @(posedge clk);
    give_up_running = 1'b0;
    finish_run(640);

    $display("give_up_cleanly: %0d LOST records, %0d RESTORE records, %0d late fill frames, %0d hedges",
             u_sb.kind_count[SFH_RK_LOST], u_sb.kind_count[SFH_RK_RESTORE], u_agent.late_frames,
             u_sb.n_hedges);
    if (u_sb.kind_count[SFH_RK_LOST] != 4)
      fail($sformatf("%0d LOST records, the never, late and silent answers make 4",
                     u_sb.kind_count[SFH_RK_LOST]));
    require_restores(4 * 24);
    if (u_agent.late_frames == 0) fail("no late retransmission went out after a LOST record");
    read_block_counter(SFH_BC_LATE_FILLS, value);
    if (value != u_agent.late_frames)
      fail($sformatf("LATE_FILLS reads %0d after %0d late fill frames", value, u_agent.late_frames));
    if (u_sb.n_hedges == 0) fail("no hedge fired, the gate was never exercised");
  endtask

  // DR-30: restores just inside the replay buffer, each followed at once by line A at full rate
  task automatic test_dr30_restore_near_window();
    int unsigned offsets[3] = '{8191, 8190, 8000};
    logic [31:0] lo, hi;
    longint unsigned commit_point, r_seen, limit;
    venue_directed(16, 1'b0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    knob("idle_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 16);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(40);
    wait_for("LOST record", COUNT_LOST, 1, 30000);

    // every later gap is answered, with time for a rescan of the whole buffer
    u_agent.mode = AG_FULL;
    apb_write(SFH_REG_REQ_TIMEOUT, 40000);
    u_sb.req_timeout = 40000;
    knob("resume", 1);
    limit = 1100;
    sfh_dpi_venue_set_limit(limit);

    foreach (offsets[k]) begin
      wait_quiet(500);
      apb_read(SFH_REG_COMMIT_LO, lo);
      apb_read(SFH_REG_COMMIT_HI, hi);
      commit_point = {hi, lo};
      if (commit_point != sfh_dpi_venue_next_seq())
        fail($sformatf("COMMIT %0d before the restore, the venue ends at %0d", commit_point,
                       sfh_dpi_venue_next_seq()));
      $display("dr30: restore of sym %0d+4 as of %0d, %0d below COMMIT %0d", 4 * k,
               commit_point - offsets[k], offsets[k], commit_point);
      sfh_dpi_settled();
      shut_restoring(4 * k, 4);
      r_seen = r_last_cycle;
      snapshot(4 * k, 4, commit_point - offsets[k], 4);
      while (r_last_cycle == r_seen) @(posedge clk);
      knob("resume", 1);
      limit = sfh_dpi_venue_frames() + 300;
      sfh_dpi_venue_set_limit(limit);
    end
    finish_run(limit);
    require_restores(12);
  endtask

  // DR-30: each restore is decided while the record stream trickles, so that line A frames are
  // decided behind the snapshot frame before its record reaches the speculation controller
  task automatic test_dr30_restore_behind_stall();
    int unsigned offsets[3] = '{8191, 8190, 8000};
    logic [31:0] lo, hi;
    longint unsigned expected_now, limit, deadline;
    int unsigned behind;
    venue_directed(16, 1'b0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    knob("idle_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 16);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(40);
    wait_for("LOST record", COUNT_LOST, 1, 30000);

    u_agent.mode = AG_FULL;
    apb_write(SFH_REG_REQ_TIMEOUT, 40000);
    u_sb.req_timeout = 40000;
    knob("resume", 1);
    limit = 1100;
    sfh_dpi_venue_set_limit(limit);

    foreach (offsets[k]) begin
      wait_quiet(500);

      // eight frames back the message path up behind a record stream at 2%
      rec_ready_ppm = 20000;
      knob("resume", 1);
      limit = sfh_dpi_venue_frames() + 8;
      sfh_dpi_venue_set_limit(limit);
      deadline = cycle + 100000;
      while ((!sfh_dpi_venue_idle() || u_dut.a_hd_valid || !u_dut.u_arb.idle) && cycle < deadline)
        @(posedge clk);
      if (cycle >= deadline) fail("line A did not drain into the message path");
      apb_read(SFH_REG_EXPECTED_LO, lo);
      apb_read(SFH_REG_EXPECTED_HI, hi);
      expected_now = {hi, lo};
      if (expected_now != sfh_dpi_venue_next_seq())
        fail($sformatf("EXPECTED %0d with the records held back, the venue ends at %0d",
                       expected_now, sfh_dpi_venue_next_seq()));

      $display("dr30: restore of sym %0d+4 as of %0d, %0d below EXPECTED, records at 2%%", 4 * k,
               expected_now - offsets[k], offsets[k]);
      sfh_dpi_settled();
      shut_restoring(4 * k, 4);
      snapshot(4 * k, 4, expected_now - offsets[k], 4);
      deadline = cycle + 100000;
      while (!(u_dut.u_arb.d_dispatch && u_dut.u_arb.d_snap) && cycle < deadline) @(posedge clk);
      if (cycle >= deadline) fail("the snapshot frame was not dispatched");

      // line A resumes at full rate, and the records flow again once the restore is decided
      knob("resume", 1);
      limit = sfh_dpi_venue_frames() + 300;
      sfh_dpi_venue_set_limit(limit);
      behind = 0;
      deadline = cycle + 100000;
      while (!u_dut.u_spc.restore && cycle < deadline) begin
        if (u_dut.u_arb.decide && u_dut.u_arb.sel_line == SFH_LINE_A) behind++;
        @(posedge clk);
      end
      if (cycle >= deadline) fail("the restore was not decided");
      rec_ready_ppm = 1000000;
      $display("dr30: %0d line A decisions between the snapshot frame and its restore", behind);
      if (behind == 0) fail("no line A frame was decided while the restore was on its way");
    end
    finish_run(limit);
    require_restores(12);
  endtask

  // DR-30: a snapshot of symbols that are not stale, as of N with N + 8193 just above expected,
  // is ignored and must leave the window at the commit point
  task automatic test_dr30_ignored_snapshot_hold();
    longint unsigned end_seq, r_seen;
    logic [31:0] value;
    venue_directed(16, 1'b0);
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    knob("idle_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 16);
    u_agent.mode = AG_FULL;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(900);
    wait_quiet(500);
    end_seq = sfh_dpi_venue_next_seq();
    if (end_seq < 8300) fail($sformatf("the venue ends at %0d, below the replay buffer", end_seq));

    // N + 8193 is four above expected, and every line frame holds at least eight messages
    sfh_dpi_settled();
    r_seen = r_last_cycle;
    snapshot(0, 4, end_seq - 8189, 4);
    while (r_last_cycle == r_seen) @(posedge clk);
    knob("resume", 1);
    finish_run(sfh_dpi_venue_frames() + 100);

    read_line_counter(0, SFH_LC_DROPPED, value);
    $display("dr30: ignored snapshot as of %0d, %0d line A frames dropped, %0d LOST records",
             end_seq - 8189, value, u_sb.kind_count[SFH_RK_LOST]);
    if (value != 0) fail($sformatf("%0d line A frames dropped after an ignored snapshot", value));
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records with every gap answered", u_sb.kind_count[SFH_RK_LOST]));
  endtask

  // DR-28: a walking symbol holds the window base while line A runs at full rate
  longint unsigned walk_drops;

  task automatic count_walk_drops();
    forever begin
      @(posedge clk);
      if (u_dut.u_arb.d_dropped && u_dut.u_arb.spc_walks_pending &&
          u_dut.u_arb.spc_walk_low < u_dut.u_arb.spc_commit)
        walk_drops++;
    end
  endtask

  // The records are throttled from the COMMIT record on, so that the scan and then the walk of the
  // busy symbol fall behind the line and the window base is the walk position.
  task automatic throttle_after_commit();
    while (u_sb.commit_cycles.size() == 0) @(posedge clk);
    rec_ready_ppm = 300000;
    while (!sfh_dpi_venue_idle()) @(posedge clk);
    rec_ready_ppm = 1000000;
  endtask

  task automatic dr28_walk_run(input int unsigned frames, input bit overload);
    logic [31:0] value;
    venue_directed(8, 1'b0);
    knob("idle_ppm", 0);
    knob("min_msgs", 20);
    knob("max_msgs", 40);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 900000);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    overflow_ok = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 12000;
    u_agent.delay_max = 12000;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{60000, 2};
    walk_drops = 0;
    bring_up();
    fork
      count_walk_drops();
      throttle_after_commit();
    join_none
    start_traffic();
    sfh_dpi_venue_set_limit(frames);
    wait_quiet(2000);
    if (overload) expect_window = u_sb.window_losses;
    end_checks();

    read_line_counter(0, SFH_LC_DROPPED, value);
    $display("dr28: %0d line A frames dropped, %0d of them while a walk held the window base",
             value, walk_drops);
    $display("dr28: %0d gaps lost to the window limit", u_sb.window_losses);
    if (walk_drops == 0) fail("no frame was dropped while a walk held the window base");
    if (overload && u_sb.window_losses == 0)
      fail("the record stream kept up and no gap was lost to the window limit");
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
    require_kind(SFH_RK_SYM_COMMIT, "SYM_COMMIT");
  endtask

  task automatic test_dr28_walk_window();
    dr28_walk_run(850, 1'b0);
  endtask

  // The throttle holds for the whole run, so the range dropped under the walks grows into one gap,
  // which the window limit declares lost before the recovery stream fills it.
  task automatic test_dr28_walk_window_long();
    dr28_walk_run(1000, 1'b1);
  endtask

  // DR-30: line A frames decided behind each restoring snapshot frame, at all three restores.
  // The stimulus can be varied with plusargs of the same names: the frames and record rate of
  // the back-up, the message count of the frames after the snapshot, a full hold of the records
  // from the dispatch (freeze), line A resumed before the snapshot (early), and leading records
  // of symbols 12 to 15, which are restored first and then ignored (pad).
  int unsigned reach_backup = 8;
  int unsigned reach_backup_ppm = 20000;
  int unsigned reach_after_msgs = 1;
  int unsigned reach_freeze = 0;
  int unsigned reach_freeze_max = 400;
  int unsigned reach_early = 0;
  int unsigned reach_per_frame = 4;
  int unsigned reach_pad = 0;

  task automatic reach_options();
    void'($value$plusargs("reach_backup=%d", reach_backup));
    void'($value$plusargs("reach_backup_ppm=%d", reach_backup_ppm));
    void'($value$plusargs("reach_after_msgs=%d", reach_after_msgs));
    void'($value$plusargs("reach_freeze=%d", reach_freeze));
    void'($value$plusargs("reach_freeze_max=%d", reach_freeze_max));
    void'($value$plusargs("reach_early=%d", reach_early));
    void'($value$plusargs("reach_per_frame=%d", reach_per_frame));
    void'($value$plusargs("reach_pad=%d", reach_pad));
  endtask

  // Frames of one message fit below N + 8193 even at the restore 8,191 below expected, where the
  // snapshot hold keeps longer ones waiting. Line A resumed before the snapshot frame is passed on
  // can move H past N + 8193 first and make the records late, so it resumes at the dispatch.
  task automatic test_dr30_restore_reach();
    int unsigned offsets[3] = '{8191, 8190, 8000};
    int unsigned reached = 0;
    logic [31:0] lo, hi;
    longint unsigned expected_now, limit, deadline, held_until;
    longint unsigned dispatched_at, decided_at, other_at;
    int unsigned behind, other;
    reach_options();
    venue_directed(16, 1'b0);
    plan(10, PLAN_DROP, 0);
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    knob("idle_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("min_msgs", 8);
    knob("max_msgs", 16);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{2000, 1};
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(40);
    wait_for("LOST record", COUNT_LOST, 1, 30000);

    u_agent.mode = AG_FULL;
    apb_write(SFH_REG_REQ_TIMEOUT, 40000);
    u_sb.req_timeout = 40000;
    knob("resume", 1);
    limit = 1100;
    sfh_dpi_venue_set_limit(limit);

    // symbols 12 to 15 are restored first, so that their records can lead a later snapshot frame
    if (reach_pad != 0) begin
      wait_quiet(500);
      sfh_dpi_settled();
      shut_restoring(12, 4);
      snapshot(12, 4, sfh_dpi_venue_next_seq() - 1, 4);
      knob("resume", 1);
      limit = sfh_dpi_venue_frames() + 40;
      sfh_dpi_venue_set_limit(limit);
    end

    foreach (offsets[k]) begin
      wait_quiet(500);

      // the message path backs up behind a slow record stream
      knob("min_msgs", 8);
      knob("max_msgs", 16);
      rec_ready_ppm = reach_backup_ppm;
      knob("resume", 1);
      limit = sfh_dpi_venue_frames() + reach_backup;
      sfh_dpi_venue_set_limit(limit);
      deadline = cycle + 100000;
      while ((!sfh_dpi_venue_idle() || u_dut.a_hd_valid || !u_dut.u_arb.idle) && cycle < deadline)
        @(posedge clk);
      if (cycle >= deadline) fail("line A did not drain into the message path");
      apb_read(SFH_REG_EXPECTED_LO, lo);
      apb_read(SFH_REG_EXPECTED_HI, hi);
      expected_now = {hi, lo};
      if (expected_now != sfh_dpi_venue_next_seq())
        fail($sformatf("EXPECTED %0d with the records held back, the venue ends at %0d",
                       expected_now, sfh_dpi_venue_next_seq()));

      $display("dr30 reach: restore of sym %0d+4 as of %0d, %0d below EXPECTED", 4 * k,
               expected_now - offsets[k], offsets[k]);
      sfh_dpi_settled();
      shut_restoring(4 * k, 4);
      knob("min_msgs", reach_after_msgs);
      knob("max_msgs", reach_after_msgs);
      snapshot((4 * k + 16 - reach_pad) % 16, 4 + reach_pad, expected_now - offsets[k], reach_per_frame);
      if (reach_early != 0) begin
        knob("resume", 1);
        limit = sfh_dpi_venue_frames() + 300;
        sfh_dpi_venue_set_limit(limit);
      end
      deadline = cycle + 100000;
      while (!(u_dut.u_arb.d_dispatch && u_dut.u_arb.d_snap) && cycle < deadline) @(posedge clk);
      if (cycle >= deadline) fail("the snapshot frame was not dispatched");
      dispatched_at = cycle;
      if (reach_freeze != 0) rec_ready_ppm = 0;
      held_until = cycle + reach_freeze_max;

      // line A at full rate, and the records flow again after a line A decision
      if (reach_early == 0) begin
        knob("resume", 1);
        limit = sfh_dpi_venue_frames() + 300;
        sfh_dpi_venue_set_limit(limit);
      end
      behind = 0;
      other = 0;
      decided_at = 0;
      other_at = 0;
      deadline = cycle + 100000;
      while (!u_dut.u_spc.restore && cycle < deadline) begin
        if (u_dut.u_arb.decide && u_dut.u_arb.sel_line == SFH_LINE_A) begin
          if (behind == 0) decided_at = cycle;
          behind++;
        end
        if (u_dut.u_arb.decide && u_dut.u_arb.sel_line != SFH_LINE_A && other == 0) other_at = cycle;
        if (u_dut.u_arb.decide && u_dut.u_arb.sel_line != SFH_LINE_A) other++;
        if (behind != 0 || cycle >= held_until) rec_ready_ppm = reach_backup_ppm;
        @(posedge clk);
      end
      if (cycle >= deadline) fail("the restore was not decided");
      rec_ready_ppm = 1000000;
      $display("dr30 reach: snapshot frame dispatched at %0d, restore at %0d, %0d line A decisions from %0d, %0d others from %0d",
               dispatched_at, cycle, behind, decided_at, other, other_at);
      if (behind != 0) reached++;
      else fail($sformatf("no line A frame was decided while the restore %0d below EXPECTED was on its way",
                          offsets[k]));
      knob("min_msgs", 8);
      knob("max_msgs", 16);
    end
    finish_run(limit);
    $display("dr30 reach: %0d of 3 restores reached", reached);
    require_restores(reach_pad != 0 ? 16 : 12);
  endtask

  // DR-50: frames of no-ops only whose line A copy has a bad FCS
  localparam int unsigned NOOP_LAG = 150;
  localparam int unsigned NOOP_BWAIT = 600;
  localparam int unsigned NOOP_BUSY_WINDOW = 64;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    bit cut;
    bit after_fill;
    string where;
  } noop_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned kind;
    longint unsigned seq;
    longint unsigned value;
  } noop_rec_t;

  noop_t noops[$];
  noop_rec_t noop_recs[$];
  bit noop_watch = 1'b0;

  always @(posedge clk)
    if (noop_watch && monitors_on && m_rec_tvalid && m_rec_tready)
      noop_recs.push_back('{cycle, m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W],
                            m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W], m_rec_tdata[SFH_REC_FV_LSB+:64]});

  task automatic run_frames(input int unsigned n);
    longint unsigned target = sfh_dpi_venue_frames() + n;
    knob("resume", 1);
    sfh_dpi_venue_set_limit(target);
    while (sfh_dpi_venue_frames() < target) @(posedge clk);
  endtask

  // the next frame holds unknown types and unknown locators only, and the lines stop after it
  task automatic noop_frame(input string where, input bit cut, input bit after_fill);
    noop_t n;
    longint unsigned f = sfh_dpi_venue_frames();
    n.first = sfh_dpi_venue_next_seq();
    n.cut = cut;
    n.after_fill = after_fill;
    n.where = where;
    sfh_dpi_venue_plan(f, PLAN_CORRUPT_A, CORRUPT_FCS);
    knob("unknown_type_ppm", 500000);
    knob("unknown_loc_ppm", 1000000);
    run_frames(1);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    n.count = sfh_dpi_venue_next_seq() - n.first;
    noops.push_back(n);
    $display("noop_frame_bad_fcs: %s, frame %0d holds %0d+%0d", where, f, n.first, n.count);
  endtask

  function automatic longint unsigned noop_first_beat(input longint unsigned first);
    foreach (u_sb.bad_frames[i])
      if (u_sb.bad_frames[i].line == 0 && u_sb.bad_frames[i].first == first)
        return u_sb.bad_frames[i].first_beat;
    return 0;
  endfunction

  function automatic bit line_b_delivered(input longint unsigned first);
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 1 && u_sb.frames[i].verdict == 0 && u_sb.frames[i].first == first)
        return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_noop_frame_bad_fcs();
    logic [31:0] value;
    longint unsigned noop_msgs = 0, lost_first;
    int unsigned commits, requests, b_line;
    bit line_b = 1'b1;
`ifdef SFH_NO_LINEB
    line_b = 1'b0;
`endif
    b_line = line_b ? 1 : 2;
    venue_directed(16, line_b);
    knob("lag_b", NOOP_LAG);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("min_msgs", 4);
    knob("max_msgs", 16);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 1500;
    u_agent.delay_max = 1500;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{NOOP_BWAIT, 20000, 2};
    noop_watch = 1'b1;
    bring_up();
    sfh_dpi_venue_set_limit(0);
    start_traffic();

    // no gap open, and the second of two in a row lies beyond the first one's rollback
    run_frames(20);
    wait_quiet(500);
    noop_frame("no gap", 1'b1, 1'b0);
    run_frames(12);
    wait_quiet(500);
    noop_frame("no gap, first of two", 1'b1, 1'b0);
    noop_frame("second of two", 1'b0, 1'b0);
    run_frames(12);
    wait_quiet(500);

    // right after the recovery stream closes the last gap, while the scan or a walk runs
    sfh_dpi_venue_plan(sfh_dpi_venue_frames(), PLAN_DROP, 0);
    commits = u_sb.commit_cycles.size();
    requests = u_sb.n_requests;
    knob("resume", 1);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames() + 200);
    wait_for("gap request", COUNT_REQUESTS, requests + 1, 20000);
    repeat (800) @(posedge clk);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    while (u_sb.commit_cycles.size() == commits) @(posedge clk);
    noop_frame("after the recovery fill", 1'b1, 1'b1);
    run_frames(12);
    wait_quiet(500);

    if (line_b) begin
      // right after line B closes a gap in B-wait
      sfh_dpi_venue_plan(sfh_dpi_venue_frames(), PLAN_B_ONLY, 0);
      lost_first = sfh_dpi_venue_next_seq();
      run_frames(2);
      while (!line_b_delivered(lost_first)) @(posedge clk);
      noop_frame("after line B closed the gap", 1'b1, 1'b0);
      run_frames(12);
      wait_quiet(500);

      // held behind a gap in B-wait, then drained once line B fills it
      sfh_dpi_venue_plan(sfh_dpi_venue_frames(), PLAN_B_ONLY, 0);
      run_frames(2);
      noop_frame("held behind a gap in B-wait", 1'b0, 1'b0);
      run_frames(12);
      wait_quiet(500);

      // the line A loss right behind a bad cut-through frame opens a gap over both
      noop_frame("cut-through, then a line A loss", 1'b1, 1'b0);
      sfh_dpi_venue_plan(sfh_dpi_venue_frames(), PLAN_B_ONLY, 0);
      run_frames(12);
    end
    finish_run(sfh_dpi_venue_frames());
    noop_watch = 1'b0;

    // every no-op frame against its records
    foreach (noops[i]) begin
      longint unsigned beat = noop_first_beat(noops[i].first);
      int unsigned verdicts = 0, busy = 0, in_frame = 0;
      noop_msgs += noops[i].count;
      foreach (noop_recs[r]) begin
        if (noop_recs[r].kind <= SFH_RK_MSG_REPLAY && noop_recs[r].seq >= noops[i].first &&
            noop_recs[r].seq < noops[i].first + noops[i].count)
          in_frame++;
        if (noop_recs[r].kind == SFH_RK_VERDICT && noop_recs[r].seq == noops[i].first &&
            !noop_recs[r].value[47] && noop_recs[r].value[15:0] == 16'(noops[i].count))
          verdicts++;
        if (beat != 0 && noop_recs[r].cycle > beat && noop_recs[r].cycle <= beat + NOOP_BUSY_WINDOW &&
            (noop_recs[r].kind == SFH_RK_MSG_REPLAY || noop_recs[r].kind == SFH_RK_SYM_COMMIT ||
             (noop_recs[r].kind == SFH_RK_MSG_COMMITTED && noop_recs[r].seq < noops[i].first)))
          busy++;
      end
      $display("noop_frame_bad_fcs: %s, %0d+%0d, first beat at %0d, %0d bad VERDICT, %0d scan or walk records in the %0d cycles after it",
               noops[i].where, noops[i].first, noops[i].count, beat, verdicts, busy, NOOP_BUSY_WINDOW);
      if (beat == 0) fail($sformatf("line A's copy of %0d+%0d did not end with a bad FCS", noops[i].first, noops[i].count));
      if (in_frame != 0)
        fail($sformatf("%0d message records inside the no-op frame %0d+%0d", in_frame, noops[i].first,
                       noops[i].count));
      if (noops[i].cut && verdicts != 1)
        fail($sformatf("%0d bad VERDICT records for the cut-through no-op frame %0d+%0d (%s)", verdicts,
                       noops[i].first, noops[i].count, noops[i].where));
      if (noops[i].after_fill && busy == 0)
        fail($sformatf("no scan or walk record in the %0d cycles after the first beat of %0d+%0d",
                       NOOP_BUSY_WINDOW, noops[i].first, noops[i].count));
    end

    // counters of the interface specification for the bad copies and the good ones
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records with every gap answered", u_sb.kind_count[SFH_RK_LOST]));
    check_counter_value("line A BAD_FCS", 1'b0, 0, SFH_LC_BAD_FCS, noops.size());
    check_counter_value("line A UNKNOWN_TYPE", 1'b0, 0, SFH_LC_UNKNOWN_TYPE, 0);
    check_counter_value("line A UNKNOWN_LOC", 1'b0, 0, SFH_LC_UNKNOWN_LOC, 0);
    check_counter_value("line A MESSAGES", 1'b0, 0, SFH_LC_MESSAGES, u_sb.line_messages[0]);
    check_counter_value("good copies UNKNOWN_TYPE", 1'b0, b_line, SFH_LC_UNKNOWN_TYPE,
                        u_sb.line_unknown_type[b_line]);
    check_counter_value("good copies UNKNOWN_LOC", 1'b0, b_line, SFH_LC_UNKNOWN_LOC,
                        u_sb.line_unknown_loc[b_line]);
    if (u_sb.line_unknown_type[b_line] + u_sb.line_unknown_loc[b_line] != noop_msgs)
      fail($sformatf("the model counts %0d no-ops on line %0d, the no-op frames hold %0d",
                     u_sb.line_unknown_type[b_line] + u_sb.line_unknown_loc[b_line], b_line, noop_msgs));
  endtask

  `SFH_TOP_TEST(dr05_snapshot_after_live)
  `SFH_TOP_TEST(dr10_restore_in_gap)
  `SFH_TOP_TEST(retrans_mid_snapshot)
  `SFH_TOP_TEST(snapshot_before_loss)
  `SFH_TOP_TEST(fill_below_snapshot)
  `SFH_TOP_TEST(give_up_cleanly)
  `SFH_TOP_TEST(dr30_restore_near_window)
  `SFH_TOP_TEST(dr30_ignored_snapshot_hold)
  `SFH_TOP_TEST(dr30_restore_behind_stall)
  `SFH_TOP_TEST(dr28_walk_window)
  `SFH_TOP_TEST(dr28_walk_window_long)
  `SFH_TOP_TEST(dr30_restore_reach)
  `SFH_TOP_TEST(noop_frame_bad_fcs)
