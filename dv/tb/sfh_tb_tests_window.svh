  // window limit: a frame beyond expected decided while what lies ahead of it is still on its way
  // to the speculation controller
  localparam longint unsigned AHEAD_START = 42370;
  localparam longint unsigned AHEAD_GAP = AHEAD_START + 40;
  localparam int unsigned AHEAD_GAP_COUNT = 20;
  localparam longint unsigned AHEAD_LOSS = AHEAD_START + 8140;
  localparam int unsigned AHEAD_F_COUNT = 5;
  localparam int unsigned AHEAD_TAIL = 360;
  localparam int unsigned AHEAD_RESUME = 3000;
  localparam int unsigned AHEAD_REACH = 8;
  localparam int unsigned AHEAD_RESTORE_DEPTH = 8000;
  localparam int unsigned AHEAD_SHORT_LOSS = 200;
  localparam int unsigned AHEAD_LONG_LOSS = 400;
  localparam int unsigned AHEAD_RESTORED = 4;
  localparam int unsigned AHEAD_LOST_TIMEOUT = 30000;
  localparam int unsigned LATER_TIMEOUT = 20000;
  localparam int unsigned LATER_RETRIES = 3;
  localparam int unsigned AHEAD_BACKLOG = 80;
  localparam int unsigned HELD_RELEASE = 200;
  localparam int unsigned SLOW_RELEASE = 2000;

  // a frame of side-coded messages has a known length
  localparam int unsigned FRAME_OVERHEAD = 62;
  localparam int unsigned SIDE_BYTES = 34;

  localparam int REL_A = 0;
  localparam int REL_B = 1;
  localparam int REL_R = 2;
  localparam int REL_SNAP = 3;

  function automatic int unsigned side_beats(input int unsigned messages);
    int unsigned bytes = FRAME_OVERHEAD + SIDE_BYTES * messages;
    return ((bytes < 60 ? 60 : bytes) + 7) / 8;
  endfunction

  task automatic side_coded(input bit on);
    knob("side_only", on);
    knob("empty_ppm", on ? 0 : 700000);
  endtask

  // arbiter events around the frame under test
  // What lies ahead has been taken once the count of frames or LOST reports in flight to the
  // speculation controller is back to zero, a cycle or two after the controller took it.
  bit ahead_watch = 1'b0;
  bit ahead_lost = 1'b0;
  bit ahead_snap = 1'b0;
  string ahead_what;
  int ahead_line;
  int f_line;
  longint unsigned f_first;
  longint unsigned f_last_beat;
  longint unsigned ahead_sent, ahead_taken, hold_shown, f_decided;
  int unsigned f_fly;
  bit f_hold;

  wire [31:0] ahead_fly = ahead_lost ? 32'(u_dut.u_arb.u_seq.lost_fly_q) : 32'(u_dut.u_arb.u_seq.fly_q);
  wire walk_hold_now = u_dut.u_arb.spc_walks_pending && u_dut.u_arb.spc_walk_low < u_dut.u_arb.spc_commit;

  always @(posedge clk)
    if (ahead_watch) begin
      if (ahead_sent == 0) begin
        if (ahead_lost ? ahead_fly != 0 :
            u_dut.u_arb.d_dispatch && u_dut.u_arb.sel_line == ahead_line &&
            (!ahead_snap || u_dut.u_arb.d_snap)) begin
          ahead_sent = cycle;
          $display("[%0d] %s sent", cycle, ahead_what);
        end
      end else if (ahead_taken == 0 && cycle > ahead_sent + 1 && ahead_fly == 0) begin
        ahead_taken = cycle;
        $display("[%0d] %s taken, nothing left in flight", cycle, ahead_what);
      end
      if (ahead_sent != 0 && hold_shown == 0 && walk_hold_now) hold_shown = cycle;
      if (f_decided == 0 && f_last_beat != 0 && cycle > f_last_beat && u_dut.u_arb.decide &&
          u_dut.u_arb.sel_line == f_line) begin
        f_decided = cycle;
        f_fly = ahead_fly;
        f_hold = walk_hold_now;
        $display("[%0d] F decided, last beat at %0d, %0d in flight, walk hold %0d", cycle, f_last_beat, f_fly,
                 f_hold);
      end
    end

  task automatic watch_ahead(input int line, input bit lost, input bit snap, input int frame_line);
    ahead_line = line;
    ahead_lost = lost;
    ahead_snap = snap;
    if (lost) ahead_what = "the LOST report ahead of F";
    else if (snap) ahead_what = "the snapshot frame ahead of F";
    else ahead_what = "the fill ahead of F";
    f_line = frame_line;
    f_last_beat = 0;
    ahead_sent = 0;
    ahead_taken = 0;
    hold_shown = 0;
    f_decided = 0;
    ahead_watch = 1'b1;
  endtask

  // the seed draws the offset unless a plusarg gives it
  function automatic int draw_offset(input int low, input int high);
    int offset = low + int'($urandom_range(high - low));
    void'($value$plusargs("ahead_offset=%d", offset));
    return offset;
  endfunction

  task automatic probe_start(input int unsigned timeout, input int unsigned retries,
                             input bit never_first = 1'b1);
    f_first = AHEAD_LOSS + AHEAD_SHORT_LOSS;
    venue_directed(10, 1'b0);
    knob("first_seq", AHEAD_START);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("vlan_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("empty_ppm", 700000);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{30, timeout, retries};
    expect_tail = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    if (never_first) begin
      u_agent.script_sizes.push_back(1);
      u_agent.script_order.push_back(0);
      u_agent.script_styles.push_back(AS_NEVER);
    end
    bring_up();
  endtask

  // Line A runs to AHEAD_LOSS with gap 1 requested and never answered. Every message of gap 1 is
  // side-coded, so its fill has a known length and touches most symbols. A backlog is the last
  // messages before the loss, sent side-coded in frames of 40 after the record stream has slowed to
  // 2%, so that the records of the frames behind them wait.
  task automatic probe_feed(input int unsigned backlog);
    logic [31:0] expected_lo, commit_lo;
    longint unsigned feed_end = AHEAD_LOSS - backlog;
    while (sfh_dpi_venue_next_seq() < AHEAD_GAP) send_frame(AHEAD_GAP, 5, 40);
    side_coded(1'b1);
    send_frame(AHEAD_GAP + AHEAD_GAP_COUNT, AHEAD_GAP_COUNT, 0, 1'b1);
    side_coded(1'b0);
    while (sfh_dpi_venue_next_seq() < feed_end) send_frame(feed_end, 700, 800);
    repeat (1000) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, expected_lo);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    if (expected_lo != feed_end[31:0] || commit_lo != AHEAD_GAP[31:0])
      fail($sformatf("before the loss EXPECTED_LO reads %0d and COMMIT_LO %0d, expected %0d and %0d",
                     expected_lo, commit_lo, feed_end, AHEAD_GAP));
    if (backlog == 0) return;
    rec_ready_ppm = 20000;
    side_coded(1'b1);
    while (sfh_dpi_venue_next_seq() < AHEAD_LOSS) send_frame(AHEAD_LOSS, 40, 0);
    side_coded(1'b0);
  endtask

  // the loss ahead of F, and F's own source frame when F is sent on line B
  task automatic probe_loss(input bit f_on_b);
    while (sfh_dpi_venue_next_seq() < f_first) send_frame(f_first, 100, 0, 1'b1);
    if (f_on_b) begin
      side_coded(1'b1);
      send_frame(f_first + AHEAD_F_COUNT, AHEAD_F_COUNT, 0, 1'b1);
      side_coded(1'b0);
    end

    // the venue schedules the next frame after the dropped ones
    repeat (1000) @(posedge clk);
  endtask

  // called between clock edges, so the first beat is seen in the next cycle
  task automatic release_frame(input int how, input longint unsigned first, input int unsigned count);
    longint unsigned session, start;
    int rc = 1;
    void'(sfh_dpi_session_started(session, start));
    case (how)
      REL_A: begin
        if (sfh_dpi_venue_next_seq() != first)
          fail($sformatf("line A would send %0d, not %0d", sfh_dpi_venue_next_seq(), first));
        knob("min_msgs", count);
        knob("max_msgs", count);
        sfh_dpi_venue_set_limit(sfh_dpi_venue_frames() + 1);
        knob("resume", 1);
      end
      REL_B, REL_R: rc = sfh_dpi_venue_build_exact(how, session, first, count);
      default: rc = sfh_dpi_venue_build_snapshot(0, int'(count), first, int'(count));
    endcase
    if (rc <= 0)
      fail($sformatf("venue cannot build frame %0d+%0d for release %0d (code %0d)", first, count, how, rc));
  endtask

  // F's last beat follows the last beat of the frame ahead by offset cycles
  task automatic release_pair(input int ahead_how, input longint unsigned ahead_first,
                              input int unsigned ahead_count, input int unsigned ahead_beats,
                              input int f_how, input int offset);
    int lead = int'(ahead_beats) + offset - int'(side_beats(AHEAD_F_COUNT));
    side_coded(1'b1);
    @(negedge clk);
    if (lead >= 0) begin
      release_frame(ahead_how, ahead_first, ahead_count);
      repeat (lead) @(negedge clk);
      release_frame(f_how, f_first, AHEAD_F_COUNT);
    end else begin
      release_frame(f_how, f_first, AHEAD_F_COUNT);
      repeat (-lead) @(negedge clk);
      release_frame(ahead_how, ahead_first, ahead_count);
    end
    while (f_last_beat == 0) begin
      @(posedge clk);
      f_last_beat = last_beat_of(f_line, f_first);
    end
    side_coded(1'b0);
  endtask

  // line A goes on after F, and every request after the first is answered in full
  task automatic probe_tail(input longint unsigned from_cycle);
    longint unsigned tail_end = f_first + AHEAD_F_COUNT + AHEAD_TAIL;
    while (cycle < from_cycle + AHEAD_RESUME) @(posedge clk);
    if (sfh_dpi_venue_next_seq() != f_first + AHEAD_F_COUNT)
      fail($sformatf("line A would go on from %0d, not %0d", sfh_dpi_venue_next_seq(),
                     f_first + AHEAD_F_COUNT));
    while (sfh_dpi_venue_next_seq() < tail_end) send_frame(tail_end, 40, 60);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    wait_quiet(2000);
  endtask

  function automatic longint unsigned last_beat_of(input int line, input longint unsigned first);
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == line && u_sb.frames[i].verdict == 0 && u_sb.frames[i].first == first)
        return u_sb.frames[i].last_beat;
    return 0;
  endfunction

  // timing of F against what lay ahead of it, and whether F opened its own gap
  task automatic report_ahead(input string name, input int offset, input longint unsigned ahead_last);
    string outcome = "no request for the loss";
    foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].attempt == 0 && u_sb.request_log[i].first == AHEAD_LOSS) begin
        outcome = $sformatf("first request for the loss %0d+%0d at %0d", AHEAD_LOSS,
                            u_sb.request_log[i].count, u_sb.request_log[i].cycle);
        break;
      end
    $display("%s: offset %0d, F last beat %0d, %0d after the last beat ahead", name, offset, f_last_beat,
             longint'(f_last_beat) - longint'(ahead_last));
    $display("%s: ahead sent %0d, taken %0d, walk hold shown %0d", name, ahead_sent, ahead_taken, hold_shown);
    $display("%s: F decided %0d with %0d in flight and walk hold %0d", name, f_decided, f_fly, f_hold);
    $display("%s: %s", name, outcome);
  endtask

  // F is decided once what lies ahead has been sent, while it is in flight or a few cycles after
  task automatic require_reach(input string what);
    if (ahead_sent == 0 || f_decided == 0 || f_decided < ahead_sent ||
        (f_fly == 0 && f_decided > ahead_taken + AHEAD_REACH))
      fail($sformatf("F was not decided while %s was on its way (sent %0d, taken %0d, F decided %0d)", what,
                     ahead_sent, ahead_taken, f_decided));
  endtask

  // gap 1 is requested first and only the window limit can take it
  task automatic gap1_checks();
    if (u_sb.request_log.size() == 0 || u_sb.request_log[0].first != AHEAD_GAP ||
        u_sb.request_log[0].count != AHEAD_GAP_COUNT)
      fail($sformatf("the first gap request is not for gap 1, %0d+%0d", AHEAD_GAP, AHEAD_GAP_COUNT));
    foreach (u_sb.lost_log[i])
      if (u_sb.lost_log[i].first < AHEAD_GAP ||
          u_sb.lost_log[i].first + u_sb.lost_log[i].length > AHEAD_GAP + AHEAD_GAP_COUNT)
        fail($sformatf("LOST %0d+%0d outside gap 1", u_sb.lost_log[i].first, u_sb.lost_log[i].length));
    expect_window = u_sb.kind_count[SFH_RK_LOST];
  endtask

  // Gap 1's fill and F come on the given lines, with F's last beat a seed-drawn offset after the
  // fill's. The fill is one frame of exactly the 20 messages of gap 1. With no backlog, F is decided
  // between the fill's dispatch and the cycle its end is taken for offsets of 5 to 55. A line A frame
  // ending in the same cycle as the fill goes first, and the fill is then late.
  task automatic fill_ahead_run(input string name, input int fill_how, input int f_how, input int low,
                                input int high, input int unsigned backlog, input bit slow = 1'b0);
    int offset = draw_offset(low, high);
    longint unsigned fill_last, released;
    probe_start(4000000, 0);
    if (slow) f_first = AHEAD_LOSS + AHEAD_LONG_LOSS;
    probe_feed(backlog);

    // later gaps are retried, so that fills dropped at the window limit are asked for again
    apb_write(SFH_REG_REQ_TIMEOUT, LATER_TIMEOUT);
    apb_write(SFH_REG_RETRY_LIMIT, LATER_RETRIES);
    u_sb.req_timeout = LATER_TIMEOUT;
    u_sb.retry_limit = LATER_RETRIES;
    probe_loss(f_how == REL_B);
    watch_ahead(fill_how, 1'b0, 1'b0, f_how);
    if (slow) rec_ready_ppm = 20000;
    released = cycle;
    release_pair(fill_how, AHEAD_GAP, AHEAD_GAP_COUNT, side_beats(AHEAD_GAP_COUNT), f_how, offset);
    if (backlog != 0 || slow) begin
      while (f_decided == 0 && cycle < f_last_beat + 2000) @(posedge clk);
      repeat (slow ? SLOW_RELEASE : HELD_RELEASE) @(posedge clk);
      rec_ready_ppm = 1000000;
    end
    probe_tail(released);

    fill_last = last_beat_of(fill_how, AHEAD_GAP);
    report_ahead(name, offset, fill_last);
    if (fill_last == 0)
      fail($sformatf("no good frame %0d+%0d on line %0d", AHEAD_GAP, AHEAD_GAP_COUNT, fill_how));
    if (last_beat_of(f_how, f_first) == 0)
      fail($sformatf("no good frame %0d+%0d on line %0d", f_first, AHEAD_F_COUNT, f_how));
    require_reach("the fill of gap 1");
    gap1_checks();
    end_checks();
  endtask

`ifndef SFH_NO_LINEB
  // the fill of gap 1 comes on line B, F on line A
  task automatic test_window_fill_on_lineb();
    fill_ahead_run("window_fill_on_lineb", REL_B, REL_A, 5, 55, 0);
  endtask

  // the fill of gap 1 comes on the recovery stream, F on line B
  task automatic test_window_frame_on_lineb();
    fill_ahead_run("window_frame_on_lineb", REL_R, REL_B, 5, 55, 0);
  endtask
`endif

  // The record stream runs at 2% from the release of the fill until 2,000 cycles after F is
  // decided, so the walks or, without speculation, the scan hold the window base near gap 1 while
  // F's gap leaves B-wait and is answered. F follows a loss of 400, so its rows and those of its
  // gap lie further above the rows the scan has still to read than the record FIFO can absorb.
  task automatic test_window_fill_records_slow();
    fill_ahead_run("window_fill_records_slow", REL_R, REL_A, 5, 55, 0, 1'b1);
  endtask

`ifndef SFH_NO_SPEC
  // The records of a backlog of 80 post-gap messages wait on a record stream at 2% until 200 cycles
  // after F is decided, so the fill of gap 1 is still on its way to the speculation controller over
  // a wide range of offsets. Without speculation post-gap messages produce no records before the
  // fill, so there is no backlog.
  task automatic test_window_fill_records_held();
    fill_ahead_run("window_fill_records_held", REL_R, REL_A, 0, 400, AHEAD_BACKLOG);
  endtask
`endif

  // Gap 1 runs out of retries while line A waits past the loss, and F's last beat comes up to 12
  // cycles after the retry times out, so gap 1 is lost before F is decided. F is over the window
  // limit of the commit point at gap 1 and fits the one that follows once gap 1 is lost.
  task automatic test_window_lost_ahead();
    int offset = draw_offset(0, 12);
    longint unsigned due, target, released;
    probe_start(AHEAD_LOST_TIMEOUT, 1);
    probe_feed(0);
    probe_loss(1'b0);
    if (u_sb.request_log.size() < 2 || u_sb.request_log[1].attempt != 1) begin
      fail("gap 1 was not retried before line A reached the loss");
      finish_run(sfh_dpi_venue_frames());
      return;
    end

    due = u_sb.request_log[1].cycle + AHEAD_LOST_TIMEOUT;
    target = longint'(due) + longint'(offset);
    if (cycle + side_beats(AHEAD_F_COUNT) + 2 > target) fail("line A reached the loss after gap 1 ran out");
    watch_ahead(0, 1'b1, 1'b0, REL_A);
    side_coded(1'b1);
    while (cycle + side_beats(AHEAD_F_COUNT) < target) @(posedge clk);
    @(negedge clk);
    released = cycle;
    release_frame(REL_A, f_first, AHEAD_F_COUNT);
    while (f_last_beat == 0) begin
      @(posedge clk);
      f_last_beat = last_beat_of(0, f_first);
    end
    side_coded(1'b0);
    probe_tail(released);

    report_ahead("window_lost_ahead", offset, due);
    require_reach("the LOST report of gap 1");
    if (u_sb.lost_log.size() != 1 || u_sb.lost_log[0].first != AHEAD_GAP ||
        u_sb.lost_log[0].length != AHEAD_GAP_COUNT)
      fail($sformatf("%0d LOST records, one for gap 1 (%0d+%0d) expected", u_sb.lost_log.size(), AHEAD_GAP,
                     AHEAD_GAP_COUNT));
    else if (u_sb.lost_log[0].cycle < u_sb.request_log[1].cycle + AHEAD_LOST_TIMEOUT)
      fail($sformatf("gap 1 reported lost at %0d, before its retry ran out", u_sb.lost_log[0].cycle));

    // once gap 1 is lost every symbol is stale and nothing holds the base below C, so F fits
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
    expect_window = 0;
    end_checks();
  endtask

  // Gap 1 (the second frame) is lost and every symbol stale, then line A runs on past the replay
  // buffer. A restore of four symbols as of 8,000 below expected is ahead of F, which ends 405 past
  // expected, so F is over the window until the scan has passed 212 sequence numbers. F's last beat
  // comes 2 to 26 cycles after the snapshot frame's, so F is decided before the restore is taken or
  // within a few cycles after. The model places a snapshot by the order in which frames end, so the
  // two frames never end in the same cycle.
  task automatic test_window_restore_ahead();
    int offset = draw_offset(2, 26);
    longint unsigned expected_now, snap_last = 0, released;
    logic [31:0] lo, hi;
    probe_start(2000, 0);
    f_first = AHEAD_LOSS + AHEAD_LONG_LOSS;
    sfh_dpi_venue_plan(1, PLAN_DROP, 0);
    check_late_counts = 1'b1;
    while (sfh_dpi_venue_next_seq() < AHEAD_GAP) send_frame(AHEAD_GAP, 5, 40);
    while (sfh_dpi_venue_next_seq() < AHEAD_LOSS) send_frame(AHEAD_LOSS, 100, 40);
    wait_quiet(500);
    if (u_sb.kind_count[SFH_RK_LOST] != 1)
      fail($sformatf("%0d LOST records before the restore, one expected", u_sb.kind_count[SFH_RK_LOST]));
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    expected_now = {hi, lo};
    if (expected_now != AHEAD_LOSS)
      fail($sformatf("EXPECTED %0d before the restore, not %0d", expected_now, AHEAD_LOSS));

    // later gaps are answered, with time for the scan
    apb_write(SFH_REG_REQ_TIMEOUT, 40000);
    u_sb.req_timeout = 40000;
    probe_loss(1'b0);

    sfh_dpi_settled();
    shut_restoring(0, AHEAD_RESTORED);
    watch_ahead(REL_R, 1'b0, 1'b1, REL_A);
    released = cycle;
    release_pair(REL_SNAP, AHEAD_LOSS - AHEAD_RESTORE_DEPTH, AHEAD_RESTORED, side_beats(AHEAD_RESTORED),
                 REL_A, offset);
    probe_tail(released);

    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].snapshot) snap_last = u_sb.frames[i].last_beat;
    report_ahead("window_restore_ahead", offset, snap_last);
    require_reach("the snapshot frame");
    require_restores(AHEAD_RESTORED);
    if (u_sb.kind_count[SFH_RK_LOST] != 1)
      fail($sformatf("%0d LOST records, only gap 1 may be lost", u_sb.kind_count[SFH_RK_LOST]));
    expect_window = 0;
    end_checks();
  endtask

  // As above with no symbol stale, so the snapshot's records are ignored. F waits for them and then
  // fits the window at the commit point, which is expected.
  task automatic test_window_ignored_snapshot_ahead();
    int offset = draw_offset(2, 26);
    longint unsigned expected_now, snap_last = 0, released;
    logic [31:0] lo, hi;
    probe_start(4000000, 0, 1'b0);
    f_first = AHEAD_LOSS + AHEAD_LONG_LOSS;
    check_late_counts = 1'b1;
    while (sfh_dpi_venue_next_seq() < AHEAD_LOSS) send_frame(AHEAD_LOSS, 100, 40);
    wait_quiet(500);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    expected_now = {hi, lo};
    if (expected_now != AHEAD_LOSS)
      fail($sformatf("EXPECTED %0d before the snapshot, not %0d", expected_now, AHEAD_LOSS));
    probe_loss(1'b0);

    sfh_dpi_settled();
    watch_ahead(REL_R, 1'b0, 1'b1, REL_A);
    released = cycle;
    release_pair(REL_SNAP, AHEAD_LOSS - AHEAD_RESTORE_DEPTH, AHEAD_RESTORED, side_beats(AHEAD_RESTORED),
                 REL_A, offset);
    probe_tail(released);

    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].snapshot) snap_last = u_sb.frames[i].last_beat;
    report_ahead("window_ignored_snapshot_ahead", offset, snap_last);
    require_reach("the snapshot frame");
    require_restores(0);
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records with every gap answered", u_sb.kind_count[SFH_RK_LOST]));
    expect_window = 0;
    end_checks();
  endtask

`ifndef SFH_NO_LINEB
  `SFH_TOP_TEST(window_fill_on_lineb)
  `SFH_TOP_TEST(window_frame_on_lineb)
`endif
`ifndef SFH_NO_SPEC
  `SFH_TOP_TEST(window_fill_records_held)
`endif
  `SFH_TOP_TEST(window_fill_records_slow)
  `SFH_TOP_TEST(window_lost_ahead)
  `SFH_TOP_TEST(window_restore_ahead)
  `SFH_TOP_TEST(window_ignored_snapshot_ahead)
