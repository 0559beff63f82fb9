  // a restore whose N + 8193 lies below expected but which rule 3 does not make late, with a fill
  // right behind its snapshot frame
  localparam longint unsigned BAND_START = 77676;
  localparam longint unsigned BAND_GAP = BAND_START + 9000;
  localparam longint unsigned BAND_PAIR_FIRST = BAND_START + 800;
  localparam longint unsigned BAND_PAIR_END = BAND_START + 1100;
  localparam longint unsigned BAND_N_X = BAND_START + 850;
  localparam longint unsigned BAND_N_X_REAL = BAND_START + 886;
  localparam longint unsigned BAND_N_Y = BAND_START + 810;
  localparam int unsigned BAND_LOSS = 150;
  localparam int unsigned BAND_F_COUNT = 40;
  localparam int unsigned BAND_FILL_COUNT = 40;
  localparam int unsigned BAND_X = 0;
  localparam int unsigned BAND_Y = 1;
  localparam int unsigned BAND_ANSWER_DELAY = 20000;
  localparam int unsigned BAND_STALL = 400;
  localparam int unsigned BAND_TAIL = 100;
  localparam int unsigned BAND_PAIR_FRAME = 36;
  // the LOST record of a gap lost at the end of B-wait follows X's scan up to the gap
  localparam int unsigned BAND_LOST_WAIT = 40000;

  // m_rec_tready high in one cycle of four
  bit band_quarter = 1'b0;

  always @(negedge clk) if (band_quarter) rec_ready_ppm = cycle % 4 == 0 ? 1000000 : 0;

  // how far X's scan has gone before a LOST record, from X's records
  bit band_watch = 1'b0;
  longint unsigned band_scan_top = 0;

  always @(posedge clk)
    if (band_watch && m_rec_tvalid && m_rec_tready)
      if (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_LOST) band_watch <= 1'b0;
      else if (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] <= SFH_RK_MSG_REPLAY &&
               m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W] == BAND_X &&
               m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W] > band_scan_top)
        band_scan_top <= m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];

  // The WINDOW counter is read until the request comes, because the LOST record waits behind
  // X's records while m_rec_tready is low.
  bit band_polling = 1'b0;
  longint unsigned band_lost_at = 0;

  task automatic band_poll();
    logic [31:0] window;
    while (band_polling) begin
      read_block_counter(SFH_BC_WINDOW, window);
      if (window != 0 && band_lost_at == 0) band_lost_at = cycle;
    end
  endtask

  task automatic band_at(input longint unsigned at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic band_run(input string name, input longint unsigned n_x, input bit lost_allowed);
    longint unsigned f_first = BAND_GAP + BAND_LOSS;
    longint unsigned f_end = f_first + BAND_F_COUNT;
    longint unsigned session, start, t = 0, point, y_at, x_beat = 0, y_beat = 0, y_last = 0, fill_beat = 0;
    logic [31:0] lo, hi, commit_lo, dropped_a, dropped_r;
    int unsigned y_checked = 0;
    bit lost;
    venue_directed(10, 1'b0);
    knob("first_seq", BAND_START);
    knob("hedge_en", 0);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("vlan_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("empty_ppm", 900000);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{1000, 4000000, 0};
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = BAND_ANSWER_DELAY;
    u_agent.delay_max = BAND_ANSWER_DELAY;
    bring_up();
    apb_write(SFH_REG_CTRL, sfh_dpi_cfg_read(SFH_REG_CTRL) | (1 << SFH_CTRL_INIT_STALE));
    u_sb.all_stale_since = cycle;

    // X on the even numbers and Y on the odd ones from S + 800 to S + 1099
    // A frame cut short by its payload limit discards a message it has drawn, which would shift the
    // turns, so these frames hold no more messages than always fit.
    while (sfh_dpi_venue_next_seq() < BAND_PAIR_FIRST) send_frame(BAND_PAIR_FIRST, 700, 400);
    knob("empty_ppm", 0);
    knob("live_symbols", 2);
    knob("round_robin", 1);
    while (sfh_dpi_venue_next_seq() < BAND_PAIR_END) send_frame(BAND_PAIR_END, BAND_PAIR_FRAME, 400);
    knob("round_robin", 0);
    knob("live_symbols", 0);
    knob("empty_ppm", 900000);
    while (sfh_dpi_venue_next_seq() < BAND_GAP) send_frame(BAND_GAP, 700, 400);
    repeat (1000) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    if (lo != BAND_GAP[31:0] || commit_lo != BAND_GAP[31:0])
      fail($sformatf("before the loss EXPECTED_LO reads %0d and COMMIT_LO %0d, expected %0d", lo, commit_lo,
                     BAND_GAP));

    // the loss of g to g + 149 and frame F, whose gap waits in B-wait
    knob("empty_ppm", 1000000);
    send_frame(f_first, BAND_LOSS, 0, 1'b1);
    knob("empty_ppm", 900000);
    send_frame(f_end, BAND_F_COUNT, 400);
    if (sfh_dpi_venue_next_seq() != f_end) fail($sformatf("F ends at %0d, not %0d", sfh_dpi_venue_next_seq(), f_end));
    while (t == 0) begin
      @(negedge clk);
      t = last_beat_of(0, f_first);
    end

    // F waits behind its gap and is then dropped or follows the LOST record, so H stays at g for
    // both snapshots
    sfh_dpi_passed_on(BAND_GAP);
    band_at(t + 9);
    rec_ready_ppm = 0;
    band_at(t + 19);
    snapshot(BAND_X, 1, n_x, 1);
    band_watch = 1'b1;

    // G's request, or its loss at the end of B-wait
    band_polling = 1'b1;
    fork
      band_poll();
    join_none
    while (u_sb.n_requests == 0 && band_lost_at == 0 && cycle < t + 5000) @(negedge clk);
    band_polling = 1'b0;
    lost = u_sb.n_requests == 0 && band_lost_at != 0;
    if (u_sb.n_requests == 0 && !lost) begin
      fail("the gap was neither requested nor declared lost within 5,000 cycles of F");
      rec_ready_ppm = 1000000;
      finish_run(sfh_dpi_venue_frames());
      return;
    end

    // The 10 cycles count from the offer of the LOST record, so it reaches the model before Y's
    // snapshot. The records ahead of it are taken as they come.
    rec_ready_ppm = 1000000;
    point = cycle - 1;
    if (lost) begin
      while (u_sb.lost_log.size() == 0 && cycle < band_lost_at + BAND_LOST_WAIT) @(negedge clk);
      if (u_sb.lost_log.size() == 0)
        fail($sformatf("WINDOW reads 1 but no LOST record came within %0d cycles", BAND_LOST_WAIT));
      else point = u_sb.lost_log[0].cycle;
    end
    band_at(point + 11);
    rec_ready_ppm = 0;
    read_line_counter(0, SFH_LC_DROPPED, dropped_a);
    y_at = point + 21;
    if (cycle > y_at) fail($sformatf("line A DROPPED read until %0d, after the snapshot was due", cycle));
    band_at(y_at);
    snapshot(BAND_Y, 1, BAND_N_Y, 1);
    @(negedge clk);
    if (!sfh_dpi_session_started(session, start) ||
        sfh_dpi_venue_build_exact(2, session, BAND_GAP, BAND_FILL_COUNT) != 1)
      fail($sformatf("venue cannot build the fill %0d+%0d", BAND_GAP, BAND_FILL_COUNT));
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    band_at(y_at + 1 + BAND_STALL);
    band_quarter = 1'b1;

    // line A goes on once the answer has closed the gap, so F's range is asked for as a gap
    wait_quiet(2000);
    while (sfh_dpi_venue_next_seq() < f_end + BAND_TAIL) send_frame(f_end + BAND_TAIL, 40, 400);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    wait_quiet(2000);

    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].verdict == 0) begin
        if (u_sb.frames[i].snapshot && u_sb.frames[i].first == n_x) x_beat = u_sb.frames[i].first_beat;
        if (u_sb.frames[i].snapshot && u_sb.frames[i].first == BAND_N_Y) begin
          y_beat = u_sb.frames[i].first_beat;
          y_last = u_sb.frames[i].last_beat;
        end
        if (!u_sb.frames[i].snapshot && u_sb.frames[i].first == BAND_GAP &&
            u_sb.frames[i].count == BAND_FILL_COUNT && fill_beat == 0)
          fill_beat = u_sb.frames[i].first_beat;
      end
    read_line_counter(2, SFH_LC_DROPPED, dropped_r);
    $display("%s: S %0d, g %0d, F's last beat at %0d, X's snapshot as of %0d from %0d, %s at %0d", name,
             BAND_START, BAND_GAP, t, n_x, x_beat, lost ? "LOST record" : "request accepted", point);
    $display("%s: Y's snapshot from %0d to %0d, fill from %0d, EXPECTED %0d, line A DROPPED %0d, recovery DROPPED %0d",
             name, y_beat, y_last, fill_beat, {hi, lo}, dropped_a, dropped_r);
    if (x_beat != t + 20 || y_beat != point + 22 || fill_beat != y_last + 1)
      fail("the snapshot frames or the fill did not reach the port at their planned cycles");
    if (!u_sb.restore_seq.exists(BAND_X) || u_sb.restore_seq[BAND_X] != n_x)
      fail("X has no RESTORE record at its snapshot");

    if (lost) begin
      // A gap lost at the end of B-wait is reported once the scan has applied the messages below
      // it, so every message of X from its N to g goes out ahead of the LOST record.
      longint unsigned x_top = 0;
      for (longint unsigned s = BAND_GAP - 1; s > n_x && x_top == 0; s--) begin
        int has_record, symbol;
        longint unsigned value;
        if (sfh_dpi_expect(s, has_record, symbol, value) == SFH_M_OK && has_record && symbol == BAND_X)
          x_top = s;
      end
      $display("%s: WINDOW read 1 at %0d, X's last record ahead of the LOST record is for %0d, the model's last below g %0d",
               name, band_lost_at, band_scan_top, x_top);
      if (!lost_allowed) fail("G was declared lost, its end lies within the window of X's scan");
      if (x_top == 0 || band_scan_top != x_top)
        fail($sformatf("X's records reached %0d before the LOST record, X's last message below g is %0d",
                       band_scan_top, x_top));
      if (u_sb.lost_log.size() != 1 || u_sb.lost_log[0].first != BAND_GAP ||
          u_sb.lost_log[0].length != BAND_LOSS)
        fail($sformatf("%0d LOST records, one for %0d+%0d expected", u_sb.lost_log.size(), BAND_GAP, BAND_LOSS));
      if (u_sb.request_log.size() != 0)
        fail($sformatf("gap request %0d+%0d for a gap lost at the end of B-wait", u_sb.request_log[0].first,
                       u_sb.request_log[0].count));
      if (u_sb.restore_seq.exists(BAND_Y)) fail("Y is restored as of a snapshot below a lost interval");
      require_restores(1);
      check_counter_value("LATE_SNAPS", 1'b1, 0, SFH_BC_LATE_SNAPS, 1);
      check_counter_value("LATE_FILLS", 1'b1, 0, SFH_BC_LATE_FILLS, 1);
      if (dropped_r != 1) fail($sformatf("recovery DROPPED reads %0d, the late fill must be dropped", dropped_r));
      check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
      expect_window = 1;
      end_checks();
      return;
    end

    // the case: both records restore, F is dropped, and Y's N + 8193 lies below EXPECTED
    if (u_sb.request_log.size() == 0 || u_sb.request_log[0].first != BAND_GAP ||
        u_sb.request_log[0].count != BAND_LOSS)
      fail($sformatf("the first request is not %0d+%0d", BAND_GAP, BAND_LOSS));
    if (dropped_a != 1) fail($sformatf("line A DROPPED reads %0d before Y's snapshot, F must be dropped", dropped_a));
    if ({hi, lo} != f_first || BAND_N_Y + 8193 >= f_first || BAND_N_Y + 1 < BAND_GAP - 8192)
      fail($sformatf("Y's snapshot as of %0d is not in the band below EXPECTED %0d with H at %0d", BAND_N_Y,
                     {hi, lo}, BAND_GAP));
    if (!u_sb.restore_seq.exists(BAND_Y) || u_sb.restore_seq[BAND_Y] != BAND_N_Y)
      fail("Y has no RESTORE record at its snapshot");
    require_restores(2);

    // the fill waits or is dropped, and Y's rescan applies its own messages
    if (dropped_r > 1) fail($sformatf("recovery DROPPED reads %0d, only the fill may be dropped", dropped_r));
    for (longint unsigned s = BAND_PAIR_FIRST; s < BAND_PAIR_END; s++) begin
      int has_record, symbol;
      longint unsigned value;
      if (sfh_dpi_expect(s, has_record, symbol, value) != SFH_M_OK || !has_record) continue;
      if (symbol != (s % 2 == BAND_START % 2 ? BAND_X : BAND_Y))
        fail($sformatf("the model has seq %0d for sym %0d, out of turn", s, symbol));
      if (symbol != BAND_Y || s <= BAND_N_Y) continue;
      y_checked++;
      if (!u_sb.entries.exists(s) || u_sb.entries[s].symbol != BAND_Y || u_sb.entries[s].value != value)
        fail($sformatf("Y's message %0d has no final record with the model's value %h", s, value));
    end
    if (y_checked == 0) fail("the model gives Y no record above its snapshot");
    if (u_sb.lost_log.size() != 0)
      fail($sformatf("LOST %0d+%0d with every gap answered", u_sb.lost_log[0].first, u_sb.lost_log[0].length));
    expect_window = 0;
    end_checks();
  endtask

  // X as of S + 850
  task automatic test_window_snapshot_band();
    band_run("window_snapshot_band", BAND_N_X, 1'b1);
  endtask

  // X as of S + 886, so that its scan stops between G's end and F's end minus 8,192
  task automatic test_window_snapshot_band_real();
    band_run("window_snapshot_band_real", BAND_N_X_REAL, 1'b0);
  endtask

  `SFH_TOP_TEST(window_snapshot_band)
  `SFH_TOP_TEST(window_snapshot_band_real)
