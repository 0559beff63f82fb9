  // gap expiry: a gap past the window leaves B-wait while a walk or the scan holds the window base
  localparam longint unsigned EXPIRY_START = 99280;
  localparam int unsigned EXPIRY_SYMBOLS = 10;
  localparam int unsigned EXPIRY_SYMBOL = 0;
  localparam int unsigned EXPIRY_BWAIT = 1000;
  localparam int unsigned EXPIRY_DUE_MIN = 6;
  localparam int unsigned EXPIRY_SNAP_AT = 5;
  localparam int unsigned EXPIRY_LINEB_AT = 60;
  localparam int unsigned EXPIRY_LINEB_PAUSE = 10;
  localparam int unsigned EXPIRY_RELEASE = 400;
  localparam int unsigned EXPIRY_HOLD_END = 1800;
  localparam int unsigned EXPIRY_QUIET_LIMIT = 40000;

  typedef struct {
    longint unsigned cycle;
    logic [31:0] status;
    logic [31:0] expected_lo;
    logic [31:0] commit_lo;
  } expiry_poll_t;

  // the record stream stops again at X's first REPLAY record
  bit expiry_hold_armed = 1'b0;
  longint unsigned expiry_first_replay = 0;

  always @(posedge clk)
    if (expiry_hold_armed && m_rec_tvalid && m_rec_tready &&
        m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_MSG_REPLAY &&
        m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W] == EXPIRY_SYMBOL) begin
      expiry_first_replay = cycle;
      expiry_hold_armed = 1'b0;
      rec_ready_ppm = 0;
      $display("[%0d] first REPLAY record of X, seq %0d", cycle, m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W]);
    end

  // snapshot, line B and the record stream, timed from F's last beat
  task automatic expiry_side(input longint unsigned t, input longint unsigned session);
    int rc;
    while (cycle < t + EXPIRY_SNAP_AT) @(posedge clk);
    @(negedge clk);
    rec_ready_ppm = 0;

    // F waits in B-wait, so the snapshot is decided against what lies below the gap
    sfh_dpi_passed_on(EXPIRY_START + 1000);
    snapshot(EXPIRY_SYMBOL, 1, EXPIRY_START + 800, 1);

    while (cycle < t + EXPIRY_LINEB_AT) @(posedge clk);
    for (longint unsigned first = EXPIRY_START + 1000; first < EXPIRY_START + 1080; first += 40) begin
      @(negedge clk);
      rc = sfh_dpi_venue_build_exact(1, session, first, 40);
      if (rc != 1) fail($sformatf("venue cannot build line B frame %0d+40 (code %0d)", first, rc));
      while (last_beat_of(1, first) == 0) @(posedge clk);
      repeat (EXPIRY_LINEB_PAUSE - 1) @(posedge clk);
    end

    while (cycle < t + EXPIRY_RELEASE) @(posedge clk);
    rec_ready_ppm = 1000000;
    expiry_hold_armed = 1'b1;
    while (cycle < t + EXPIRY_HOLD_END) @(posedge clk);
    expiry_hold_armed = 1'b0;
    rec_ready_ppm = 1000000;
  endtask

  // Line A sends S to S + 999 and loses S + 1,000 up to f_first, and frame F (f_first + 40) opens
  // its own gap past the window. X is restored as of S + 800 during B-wait and is left lagging by
  // line B's in-order frames of S + 1,000 to S + 1,079, and the record stream holds its walk past
  // the end of B-wait. Whether a walk or the scan holds the base when B-wait ends is read from
  // STATUS up to the earliest cycle B-wait can end, since B-wait is counted from a cycle no port
  // shows.
  task automatic expiry_run(input string name, input longint unsigned f_first);
    longint unsigned lost_first = EXPIRY_START + 1080;
    longint unsigned f_end = f_first + 40;
    longint unsigned t = 0, due, session, start, restore_at = 0;
    expiry_poll_t polls[$];
    expiry_poll_t last;
    bit in_order = 1'b0, held, walk_steady = 1'b1, quiet;
    logic [31:0] lo, commit_lo, status;
    string base;
    venue_directed(EXPIRY_SYMBOLS, 1'b0);
    knob("first_seq", EXPIRY_START);
    knob("hedge_en", 0);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{EXPIRY_BWAIT, 4000000, 0};
    expect_tail = 1'b1;
    check_late_counts = 1'b1;
    u_agent.mode = AG_NEVER;
    bring_up();
    apb_write(SFH_REG_CTRL, sfh_dpi_cfg_read(SFH_REG_CTRL) | (1 << SFH_CTRL_INIT_STALE));
    u_sb.all_stale_since = cycle;

    // line A up to S + 999
    while (sfh_dpi_venue_next_seq() < EXPIRY_START + 600) send_frame(EXPIRY_START + 600, 5, 40);
    knob("hot_symbols", 1);
    knob("hot_share_ppm", 666667);
    while (sfh_dpi_venue_next_seq() < EXPIRY_START + 1000) send_frame(EXPIRY_START + 1000, 5, 40);
    repeat (500) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_STATUS, status);
    if (lo != 32'(EXPIRY_START + 1000) || commit_lo != lo || status[SFH_STATUS_GAP_ACTIVE] ||
        status[SFH_STATUS_WALKS])
      fail($sformatf("before the loss EXPECTED_LO reads %0d, COMMIT_LO %0d and STATUS %h, expected %0d",
                     lo, commit_lo, status, EXPIRY_START + 1000));

    // the loss, X's messages first, then F
    knob("hot_share_ppm", 1000000);
    while (sfh_dpi_venue_next_seq() < lost_first) send_frame(lost_first, 40, 0, 1'b1);
    knob("hot_symbols", 0);
    knob("empty_ppm", 900000);
    while (sfh_dpi_venue_next_seq() < f_first) send_frame(f_first, 100, 0, 1'b1);
    send_frame(f_end, 40, 0);
    while (t == 0) begin
      @(posedge clk);
      t = last_beat_of(0, f_first);
    end
    due = t + EXPIRY_BWAIT + EXPIRY_DUE_MIN;
    $display("[%0d] F (%0d+40) ends at %0d, its gap can leave B-wait from %0d", cycle, f_first, t, due);
    if (!sfh_dpi_session_started(session, start)) fail("the model has no session at F");

    fork
      expiry_side(t, session);
    join_none
    while (cycle < t + EXPIRY_HOLD_END) begin
      expiry_poll_t p;
      apb_read(SFH_REG_STATUS, p.status);
      p.cycle = cycle;
      apb_read(SFH_REG_EXPECTED_LO, p.expected_lo);
      apb_read(SFH_REG_COMMIT_LO, p.commit_lo);
      polls.push_back(p);
    end
    wait_quiet_until(2000, t + EXPIRY_QUIET_LIMIT, quiet);
    if (quiet) begin
      expect_window = 1;
      end_checks();
    end else begin
      string seen = "no LOST record";
      if (u_sb.lost_log.size() > 0)
        seen = $sformatf("LOST %0d+%0d at %0d", u_sb.lost_log[$].first, u_sb.lost_log[$].length,
                         u_sb.lost_log[$].cycle);
      apb_read(SFH_REG_EXPECTED_LO, lo);
      apb_read(SFH_REG_COMMIT_LO, commit_lo);
      apb_read(SFH_REG_STATUS, status);
      fail($sformatf("%s by cycle %0d, %s, EXPECTED_LO reads %0d, COMMIT_LO %0d, STATUS %h, F ends at %0d",
                     lo != 32'(f_end) ? "F not delivered" : "no quiet end", t + EXPIRY_QUIET_LIMIT, seen, lo,
                     commit_lo, status, f_end));
    end

    // reach: X restored and line B taken in order before B-wait can end
    if (u_sb.restore_cycles.size() > 0) restore_at = u_sb.restore_cycles[0];
    last = polls[0];
    foreach (polls[i]) begin
      if (polls[i].cycle >= due) break;
      if (polls[i].expected_lo == 32'(lost_first)) in_order = 1'b1;
      if (expiry_first_replay != 0 && polls[i].cycle > expiry_first_replay && !polls[i].status[SFH_STATUS_WALKS])
        walk_steady = 1'b0;
      last = polls[i];
    end
    held = last.status[SFH_STATUS_WALKS];
    base = held ? "base held below C" : "base at C";
    $display("%s: F last beat %0d, B-wait ends at %0d at the earliest, RESTORE at %0d, first REPLAY of X at %0d",
             name, t, due, restore_at, expiry_first_replay);
    $display("%s: at %0d STATUS %h, EXPECTED_LO %0d, COMMIT_LO %0d, %s", name, last.cycle,
             last.status, last.expected_lo, last.commit_lo, base);
    foreach (u_sb.request_log[i])
      $display("%s: request %0d+%0d attempt %0d at %0d", name, u_sb.request_log[i].first,
               u_sb.request_log[i].count, u_sb.request_log[i].attempt, u_sb.request_log[i].cycle);
    foreach (u_sb.lost_log[i])
      $display("%s: LOST %0d+%0d at %0d", name, u_sb.lost_log[i].first, u_sb.lost_log[i].length,
               u_sb.lost_log[i].cycle);
    require_restores(1);
    if (restore_at == 0 || restore_at >= due)
      fail($sformatf("X's RESTORE record at %0d, B-wait can end at %0d", restore_at, due));
    if (!in_order) fail($sformatf("EXPECTED did not reach %0d before B-wait could end", lost_first));
`ifndef SFH_NO_SPEC
    if (expiry_first_replay == 0 || expiry_first_replay >= due)
      fail($sformatf("X's first REPLAY record at %0d, B-wait can end at %0d", expiry_first_replay, due));
    if (!held || !walk_steady || last.commit_lo != 32'(lost_first))
      fail($sformatf("X's walk does not hold the base below C = %0d when B-wait can end", lost_first));
`endif

    // outcome: the gap is lost from S + 1,080, requested first only with the base at C
    if (u_sb.lost_log.size() != 1 || u_sb.lost_log[0].first != lost_first ||
        u_sb.lost_log[0].length != f_first - lost_first)
      fail($sformatf("%0d LOST records, one for %0d+%0d expected", u_sb.lost_log.size(), lost_first,
                     f_first - lost_first));
    if (held) begin
      if (u_sb.request_log.size() != 0)
        fail($sformatf("gap request %0d+%0d at %0d with a walk or the scan holding the base",
                       u_sb.request_log[0].first, u_sb.request_log[0].count, u_sb.request_log[0].cycle));
    end else if (u_sb.request_log.size() != 1 || u_sb.request_log[0].first != lost_first ||
                 u_sb.request_log[0].count != f_first - lost_first || u_sb.request_log[0].cycle < due ||
                 (u_sb.lost_log.size() > 0 && u_sb.lost_log[0].cycle < u_sb.request_log[0].cycle))
      fail($sformatf("with the base at C one request for %0d+%0d before the LOST record expected",
                     lost_first, f_first - lost_first));
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
  endtask

  task automatic test_window_gap_under_walk();
    expiry_run("window_gap_under_walk", EXPIRY_START + 9600);
  endtask

  // the gap lost at the end of B-wait is 80,000 long, past a 16-bit count and past 65,535 + 8,192
  task automatic test_window_long_gap_under_walk();
    expiry_run("window_long_gap_under_walk", EXPIRY_START + 1080 + 80000);
  endtask

`ifndef SFH_NO_LINEB
  `SFH_TOP_TEST(window_gap_under_walk)
`ifndef SFH_NO_SPEC
  `SFH_TOP_TEST(window_long_gap_under_walk)
`endif
`endif
