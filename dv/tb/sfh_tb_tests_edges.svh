  // line A messages that end on the last byte lane of a beat
  bit lane_watch_on = 1'b0;
  byte unsigned lane_bytes[$];
  int unsigned lane_ends[3];
  int unsigned lane_end_beats[int unsigned];

  // Every message that ends on lane 7 and has another message behind it is counted by the number
  // of beats from its prefix to its last byte. Only the frame's own layout is used, so the counts
  // hold whatever the block makes of the frame.
  function automatic void lane_walk();
    int unsigned ip, total, stop, position, length, next;
    if (lane_bytes.size() < 60) return;
    ip = lane_bytes[12] == 8'h81 && lane_bytes[13] == 8'h00 ? 18 : 14;
    total = {lane_bytes[ip+2], lane_bytes[ip+3]};
    stop = ip + total;
    if (stop > lane_bytes.size()) return;
    position = ip + 28 + sfh_dpi_cfg_read(SFH_REG_HDR_LEN);
    while (position + 2 <= stop) begin
      length = {lane_bytes[position], lane_bytes[position+1]};
      next = position + 2 + length;
      if (next >= stop) break;
      if (next % 8 == 0 && (next - 1) / 8 - position / 8 < 3) begin
        lane_ends[(next-1)/8-position/8]++;
        if ((next - 1) / 8 == position / 8 + 1) lane_end_beats[(next-1)/8]++;
      end
      position = next;
    end
  endfunction

  always @(posedge clk)
    if (lane_watch_on && s_a_tvalid) begin
      for (int i = 0; i < 8; i++) if (s_a_tkeep[i]) lane_bytes.push_back(s_a_tdata[8*i+:8]);
      if (s_a_tlast) begin
        if (!s_a_tuser) lane_walk();
        lane_bytes.delete();
      end
    end

  localparam int unsigned LANE_END_MIN = 40;
  localparam int unsigned LANE_END_BEATS_MIN = 8;

  // Line A frames in which many messages of unknown type end on lane 7, zero, one or two beats
  // after their prefix, with known messages between them. Every record and every line counter is
  // compared with the model.
  task automatic test_message_end_last_lane();
    venue_directed(16, 1'b0);
    knob("lane_end_ppm", 400000);
    knob("min_msgs", 4);
    knob("max_msgs", 14);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    foreach (lane_ends[k]) lane_ends[k] = 0;
    lane_end_beats.delete();
    lane_watch_on = 1'b1;
    bring_up();
    start_traffic();
    finish_run(160);
    lane_watch_on = 1'b0;

    $display("message_end_last_lane: ends on lane 7 with the prefix %0d, %0d and %0d beats before, %0d end beats for one beat",
             lane_ends[0], lane_ends[1], lane_ends[2], lane_end_beats.size());
    foreach (lane_ends[k])
      if (lane_ends[k] < LANE_END_MIN)
        fail($sformatf("only %0d messages end on lane 7 %0d beats after their prefix", lane_ends[k], k));
    if (lane_end_beats.size() < LANE_END_BEATS_MIN)
      fail($sformatf("messages one beat after their prefix end on lane 7 of only %0d different beats",
                     lane_end_beats.size()));
    if (u_sb.line_unknown_type[0] == 0) fail("no message of unknown type was offered");
    require_kind(SFH_RK_VERDICT, "VERDICT");
  endtask

  // snapshots older than the first frame after a reset or a session change
  localparam longint unsigned EDGE_FIRST_SEQ = 20000;
  localparam longint unsigned EDGE_SESSION_SEQ = 50000;
  localparam longint unsigned EDGE_AFTER_RESET_SEQ = 3000;
  localparam longint unsigned EDGE_RESET_SESSION_SEQ = 7000;
  localparam longint unsigned EDGE_OLD = 100;
  localparam int unsigned EDGE_SYMBOLS = 8;
  localparam int unsigned EDGE_LATE = 3;
  localparam int unsigned EDGE_RESTORED = 3;

  task automatic edge_venue(input longint unsigned first_seq);
    venue_directed(EDGE_SYMBOLS, 1'b0);
    knob("first_seq", first_seq);
    knob("heartbeat_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("idle_ppm", 1000000);
    knob("idle_max", 30);
    expect_tail = 1'b1;
  endtask

  // every symbol stale from the first frame, as CTRL.INIT_STALE gives
  task automatic edge_start();
    int unsigned ctrl = sfh_dpi_cfg_read(SFH_REG_CTRL) | (1 << SFH_CTRL_INIT_STALE);
    apb_write(SFH_REG_CTRL, ctrl);
    start_traffic();
    u_sb.all_stale_since = cycle;
  endtask

  // Symbols 0 to 2 get a snapshot as of EDGE_OLD before the start of the session, which is below
  // the restore bound, and symbols 3 to 5 one as of the last delivered number.
  task automatic edge_snapshots(input string phase, input longint unsigned start);
    logic [31:0] lo, hi, late_count;
    int late_fills, late_snaps, restores_due, undecided;
    int unsigned restores = u_sb.kind_count[SFH_RK_RESTORE];
    longint unsigned deadline;
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    $display("[%0d] %s: EXPECTED %0d, snapshots as of %0d and %0d", cycle, phase, {hi, lo},
             start - EDGE_OLD, {hi, lo} - 1);
    if ({hi, lo} <= start) fail($sformatf("%s: EXPECTED %0d, nothing delivered from %0d", phase, {hi, lo}, start));
    if (sfh_dpi_venue_build_snapshot(0, EDGE_LATE, start - EDGE_OLD, EDGE_LATE) < 0 ||
        sfh_dpi_venue_build_snapshot(EDGE_LATE, EDGE_RESTORED, {hi, lo} - 1, EDGE_RESTORED) < 0)
      fail($sformatf("%s: venue cannot build the snapshots", phase));
    deadline = cycle + 5000;
    while (u_sb.kind_count[SFH_RK_RESTORE] < restores + EDGE_RESTORED && cycle < deadline) @(posedge clk);
    repeat (300) @(posedge clk);
    sfh_dpi_recovery_counts(late_fills, late_snaps, restores_due, undecided);
    read_block_counter(SFH_BC_LATE_SNAPS, late_count);
    $display("[%0d] %s: %0d RESTORE records, LATE_SNAPS %0d, model %0d late", cycle, phase,
             u_sb.kind_count[SFH_RK_RESTORE] - restores, late_count, late_snaps);
    if (u_sb.kind_count[SFH_RK_RESTORE] != restores + EDGE_RESTORED)
      fail($sformatf("%s: %0d RESTORE records for %0d symbols restorable", phase,
                     u_sb.kind_count[SFH_RK_RESTORE] - restores, EDGE_RESTORED));
    if (undecided != 0) fail($sformatf("%s: %0d snapshot records the model cannot decide", phase, undecided));
    if (late_count != late_snaps)
      fail($sformatf("%s: LATE_SNAPS reads %0d, the model has %0d", phase, late_count, late_snaps));
  endtask

  task automatic edge_session(input string phase, input longint unsigned start);
    longint unsigned deadline = cycle + 20000;
    while (u_sb.kind_count[SFH_RK_SESSION] == 0 && cycle < deadline) @(posedge clk);
    if (u_sb.kind_count[SFH_RK_SESSION] == 0) fail($sformatf("%s: no SESSION record", phase));
    repeat (500) @(posedge clk);
    edge_snapshots(phase, start);
  endtask

  // INIT_STALE with a session starting at EDGE_FIRST_SEQ, snapshots below and at the restore bound,
  // then a session change with the same snapshots. A reset in mid-traffic follows, and on a fresh
  // venue a session change is the first event after the start of the session, with the same
  // snapshots after it.
  task automatic test_snapshot_before_first_frame();
    int late_fills, late_snaps, restores_due, undecided;
    edge_venue(EDGE_FIRST_SEQ);
    exact_line_a = 1'b1;
    bring_up();
    sfh_dpi_venue_session_at(60, SESSION_Y, EDGE_SESSION_SEQ);
    edge_start();
    sfh_dpi_venue_set_limit(200);
    while (sfh_dpi_venue_frames() < 12) @(posedge clk);
    repeat (300) @(posedge clk);
    edge_snapshots("first session", EDGE_FIRST_SEQ);
    edge_session("session change", EDGE_SESSION_SEQ);
    sfh_dpi_recovery_counts(late_fills, late_snaps, restores_due, undecided);
    if (late_snaps != 2 * EDGE_LATE)
      fail($sformatf("the model counts %0d late snapshot records before the reset, %0d sent", late_snaps,
                     2 * EDGE_LATE));
    keep_phase_errors("before the reset");

    // reset while line A is in a frame
    while (!frame_open[0]) @(posedge clk);
    repeat (2) @(posedge clk);
    assert_reset();
    repeat (5) @(posedge clk);
    release_reset();
    edge_venue(EDGE_AFTER_RESET_SEQ);
    sfh_dpi_venue_start();
    wait_sweep();
    configure(extra_addr, extra_data);
    sfh_dpi_venue_session_at(8, SESSION_Y, EDGE_RESET_SESSION_SEQ);
    edge_start();
    sfh_dpi_venue_set_limit(120);
    edge_session("session change after the reset", EDGE_RESET_SESSION_SEQ);
    finish_run(120);
    sfh_dpi_recovery_counts(late_fills, late_snaps, restores_due, undecided);
    if (late_snaps != EDGE_LATE)
      fail($sformatf("the model counts %0d late snapshot records after the reset, %0d sent", late_snaps,
                     EDGE_LATE));
    if (u_sb.kind_count[SFH_RK_SESSION] != 1)
      fail($sformatf("%0d SESSION records after the reset for one session change",
                     u_sb.kind_count[SFH_RK_SESSION]));
  endtask

  `SFH_TOP_TEST(message_end_last_lane)
  `SFH_TOP_TEST(snapshot_before_first_frame)
