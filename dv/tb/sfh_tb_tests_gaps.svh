  // gap table and arbiter: out-of-order fills, session start, window limit, request sink, counters
  localparam longint unsigned WINDOW_LIMIT_ROWS = 8192;
  localparam longint unsigned HIGH_SESSION_START = 435245;
  localparam longint unsigned NEAR_TOP_START = 64'hFFFF_FFFF_FFFF_FC17;
  localparam int unsigned LIFE_BOUND_SLACK = 64;
  localparam int unsigned UNKNOWN_PAIR_FRAME = 20;
  localparam longint unsigned JUMP_SESSION_START = 51484;
  localparam longint unsigned JUMP_LOSS = 9028;
  localparam longint unsigned OLDEST_SESSION_START = 68800;
  localparam longint unsigned FLIGHT_SESSION_START = 42370;
  localparam int unsigned FLIGHT_OFFSET_MAX = 60;

  longint unsigned bad_verdict_firsts[$];

  always @(posedge clk)
    if (monitors_on && m_rec_tvalid && m_rec_tready &&
        m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_VERDICT && !m_rec_tdata[SFH_REC_FV_LSB+47])
      bad_verdict_firsts.push_back(m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W]);

  // COMMITTED and REPLAY records as they leave, for the tests that ask for them
  bit keep_final_records = 1'b0;
  longint unsigned kept_seqs[$];
  int unsigned kept_symbols[$];
  longint unsigned kept_values[$];

  always @(posedge clk)
    if (keep_final_records && monitors_on && m_rec_tvalid && m_rec_tready &&
        (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_MSG_COMMITTED ||
         m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_MSG_REPLAY)) begin
      kept_seqs.push_back(m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W]);
      kept_symbols.push_back(m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W]);
      kept_values.push_back(m_rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W]);
    end

  task automatic check_counter_value(input string name, input bit block, input int line, input int c,
                                input logic [31:0] expect_value);
    logic [31:0] value;
    if (block) read_block_counter(c, value);
    else read_line_counter(line, c, value);
    if (value != expect_value) fail($sformatf("%s reads %0d, expected %0d", name, value, expect_value));
  endtask

  // a gap of about 150 messages answered one message per recovery frame, in random order
  task automatic test_fill_out_of_order();
    longint unsigned prev = 0;
    int unsigned fills = 0, inversions = 0;
    venue_directed(12, 1'b0);
    knob("first_seq", 700);
    knob("min_msgs", 2);
    knob("max_msgs", 4);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 1000000);
    knob("idle_max", 10);
    for (int f = 30; f < 80; f++) plan(f, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{20, 2500, 2};
    expect_tail = 1'b1;
    u_agent.mode = AG_SHUFFLE;
    u_agent.delay_min = 200;
    u_agent.delay_max = 200;
    bring_up();
    start_traffic();
    finish_run(200);

    find_line_a_holes();
    if (hole_first.size() != 1 || hole_end[0] - hole_first[0] < 100) begin
      fail($sformatf("%0d losses on line A, one of at least 100 messages needed", hole_first.size()));
      return;
    end
    if (u_sb.request_log.size() == 0 || u_sb.request_log[0].first != hole_first[0] ||
        u_sb.request_log[0].count != hole_end[0] - hole_first[0])
      fail($sformatf("the first gap request does not ask for the loss %0d to %0d", hole_first[0],
                     hole_end[0] - 1));
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].verdict == 0 && u_sb.frames[i].count == 1 &&
          u_sb.frames[i].first >= hole_first[0] && u_sb.frames[i].first < hole_end[0]) begin
        if (fills > 0 && u_sb.frames[i].first < prev) inversions++;
        prev = u_sb.frames[i].first;
        fills++;
      end
    $display("fill_out_of_order: loss %0d to %0d, %0d fill frames, %0d out of order, %0d requests, %0d retries",
             hole_first[0], hole_end[0] - 1, fills, inversions, u_sb.n_requests, u_sb.n_retries);
    if (fills < hole_end[0] - hole_first[0] || inversions == 0)
      fail($sformatf("%0d single-message fill frames with %0d out of order for a loss of %0d", fills,
                     inversions, hole_end[0] - hole_first[0]));
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records for a gap answered in full", u_sb.kind_count[SFH_RK_LOST]));
    check_counter_value("NO_ENTRY", 1'b1, 0, SFH_BC_NO_ENTRY, 0);
    check_counter_value("recovery DROPPED", 1'b0, 2, SFH_LC_DROPPED, 0);
  endtask

  // The loss of fill_out_of_order answered by frames of 2 to 6 consecutive messages from random
  // places in the requested range, on the recovery stream (line 2) or on line B (line 1). Most
  // frames repeat messages that an earlier frame delivered and reach past them.
  task automatic straddle_run(input string name, input int fill_line);
    bit have[longint unsigned];
    int unsigned fills = 0, straddles = 0, duplicates = 0;
    longint unsigned life, first_request = 0, commit_cycle = 0, commit_seq = 0;
    logic [31:0] value;
    venue_directed(12, 1'b0);
    knob("first_seq", 700);
    knob("min_msgs", 2);
    knob("max_msgs", 4);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 1000000);
    knob("idle_max", 10);
    for (int f = 30; f < 80; f++) plan(f, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{20, 2500, 2};
    expect_tail = 1'b1;
    u_agent.mode = AG_NEVER;
    u_agent.straddle = 1'b1;
    u_agent.straddle_line = fill_line;
    u_agent.delay_min = 200;
    u_agent.delay_max = 200;
    bring_up();
    life = longint'(sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT)) * (sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT) + 1) +
        LIFE_BOUND_SLACK;
    start_traffic();
    finish_run(200);

    find_line_a_holes();
    if (hole_first.size() != 1 || hole_end[0] - hole_first[0] < 100) begin
      fail($sformatf("%0d losses on line A, one of at least 100 messages needed", hole_first.size()));
      return;
    end
    if (u_sb.request_log.size() == 0 || u_sb.request_log[0].first != hole_first[0] ||
        u_sb.request_log[0].count != hole_end[0] - hole_first[0]) begin
      fail($sformatf("the first gap request does not ask for the loss %0d to %0d", hole_first[0],
                     hole_end[0] - 1));
      return;
    end
    first_request = u_sb.request_log[0].cycle;

    // a fill frame whose messages were all delivered before it is a duplicate
    foreach (u_sb.frames[i]) begin
      int unsigned seen = 0;
      if (u_sb.frames[i].verdict != 0 || u_sb.frames[i].snapshot || u_sb.frames[i].count == 0) continue;
      for (longint unsigned s = u_sb.frames[i].first; s < u_sb.frames[i].first + u_sb.frames[i].count; s++)
        if (have.exists(s)) seen++;
        else have[s] = 1'b1;
      if (u_sb.frames[i].line != fill_line) continue;
      fills++;
      if (seen == u_sb.frames[i].count) duplicates++;
      else if (seen != 0) straddles++;
    end

    foreach (u_sb.commit_seqs[i])
      if (commit_cycle == 0 && u_sb.commit_seqs[i] >= hole_end[0]) begin
        commit_cycle = u_sb.commit_cycles[i];
        commit_seq = u_sb.commit_seqs[i];
      end
    $display("%s: loss %0d to %0d, %0d requests, %0d retries, %0d fill frames, %0d straddling, %0d duplicate",
             name, hole_first[0], hole_end[0] - 1, u_sb.n_requests, u_sb.n_retries, fills, straddles,
             duplicates);
    if (commit_cycle != 0)
      $display("%s: first request at %0d, COMMIT record %0d at %0d, %0d cycles, limit %0d", name,
               first_request, commit_seq, commit_cycle, commit_cycle - first_request, life);

    if (straddles == 0) fail("no fill frame reached past a message delivered before it");
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("LOST record %0d+%0d at cycle %0d for a gap answered in full", u_sb.lost_log[0].first,
                     u_sb.lost_log[0].length, u_sb.lost_log[0].cycle));
    if (commit_cycle == 0) fail($sformatf("no COMMIT record past the end of the loss at %0d", hole_end[0]));
    else if (commit_cycle > first_request + life)
      fail($sformatf("COMMIT record past the loss %0d cycles after the first request, limit %0d",
                     commit_cycle - first_request, life));
    check_counter_value(fill_line == 2 ? "recovery DUPLICATE" : "line B DUPLICATE", 1'b0, fill_line,
                        SFH_LC_DUPLICATE, duplicates);
    check_counter_value(fill_line == 2 ? "recovery DROPPED" : "line B DROPPED", 1'b0, fill_line,
                        SFH_LC_DROPPED, 0);
    check_counter_value("NO_ENTRY", 1'b1, 0, SFH_BC_NO_ENTRY, 0);
  endtask

  task automatic test_fill_straddle_delivered();
    straddle_run("fill_straddle_delivered", 2);
  endtask

`ifndef SFH_NO_LINEB
  task automatic test_fill_straddle_lineb();
    straddle_run("fill_straddle_lineb", 1);
  endtask
`endif

  // the second frame of a session that starts above 8,192 follows the first with no idle cycle
  task automatic test_session_start_high();
    venue_directed(16, 1'b0);
    knob("first_seq", HIGH_SESSION_START);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("no_ifg", 1);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    u_sb.exact_hedges = 1'b1;
    bring_up();
    start_traffic();
    finish_run(40);

    if (u_sb.frames.size() < 2 || u_sb.frames[0].line != 0 || u_sb.frames[0].verdict != 0 ||
        u_sb.frames[0].first != HIGH_SESSION_START || u_sb.frames[1].line != 0 ||
        u_sb.frames[1].verdict != 0 || u_sb.frames[1].first_beat != u_sb.frames[0].last_beat + 1)
      fail("the session does not start with two good line A frames back to back");
    if (u_sb.request_log.size() != 0)
      fail($sformatf("gap request %0d+%0d in a run without loss", u_sb.request_log[0].first,
                     u_sb.request_log[0].count));
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
    check_counter_value("GAPS", 1'b1, 0, SFH_BC_GAPS, 0);
    check_counter_value("SUPPRESSED", 1'b1, 0, SFH_BC_SUPPRESSED, 0);
  endtask

  // An unanswered gap holds the commit point, and sparse frames of mostly empty messages reach the
  // window limit. Frames are released one at a time, 800 cycles apart.
  task automatic test_window_trigger_frame();
    longint unsigned lost_first = 1030, trigger_first = 0, trigger_end = 0;
    venue_directed(16, 1'b0);
    knob("first_seq", 1000);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("min_msgs", 30);
    knob("max_msgs", 30);
    plan(1, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{4000000, 0};
    expect_tail = 1'b1;
    expect_window = 1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.script_sizes.push_back(1);
    u_agent.script_order.push_back(0);
    u_agent.script_styles.push_back(AS_NEVER);
    bring_up();
    sfh_dpi_venue_set_limit(1);
    start_traffic();
    while (sfh_dpi_venue_frames() < 1) @(posedge clk);
    knob("min_msgs", 5);
    knob("max_msgs", 5);
    sfh_dpi_venue_set_limit(2);
    while (sfh_dpi_venue_frames() < 2) @(posedge clk);
    if (sfh_dpi_venue_next_seq() != lost_first + 5)
      fail($sformatf("the lost frame ends at %0d", sfh_dpi_venue_next_seq()));
    knob("min_msgs", 1);
    knob("max_msgs", 700);
    knob("empty_ppm", 900000);
    while (sfh_dpi_venue_next_seq() <= 10000) begin
      sfh_dpi_venue_set_limit(sfh_dpi_venue_frames() + 1);
      knob("resume", 1);
      repeat (800) @(posedge clk);
    end
    finish_run(sfh_dpi_venue_frames());

    foreach (u_sb.frames[i])
      if (trigger_end == 0 && u_sb.frames[i].line == 0 && u_sb.frames[i].verdict == 0 &&
          u_sb.frames[i].first + u_sb.frames[i].count > lost_first + WINDOW_LIMIT_ROWS) begin
        trigger_first = u_sb.frames[i].first;
        trigger_end = u_sb.frames[i].first + u_sb.frames[i].count;
      end
    $display("window_trigger_frame: frame %0d to %0d passes %0d, %0d LOST records, %0d requests",
             trigger_first, trigger_end - 1, lost_first + WINDOW_LIMIT_ROWS, u_sb.kind_count[SFH_RK_LOST],
             u_sb.n_requests);
    if (trigger_end == 0 || trigger_first > lost_first + WINDOW_LIMIT_ROWS)
      fail("no good line A frame would move expected past the window limit");
    if (u_sb.lost_log.size() != 1 || u_sb.lost_log[0].first != lost_first || u_sb.lost_log[0].length != 5)
      fail($sformatf("%0d LOST records, one for %0d+5 expected", u_sb.lost_log.size(), lost_first));
    foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].first != lost_first)
        fail($sformatf("gap request %0d+%0d at cycle %0d after the window limit",
                       u_sb.request_log[i].first, u_sb.request_log[i].count, u_sb.request_log[i].cycle));
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);
  endtask

  // a session that ends one below 2^64, with a loss near its start filled by the answer
  task automatic test_window_near_top();
    longint unsigned lost_first = NEAR_TOP_START + 8;
    venue_directed(16, 1'b0);
    knob("first_seq", NEAR_TOP_START);
    knob("min_msgs", 4);
    knob("max_msgs", 4);
    knob("heartbeat_ppm", 0);
    plan(2, PLAN_DROP, 0);
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    sfh_dpi_venue_set_limit(1);
    start_traffic();

    // a pause after the first frame keeps the session start apart from the case
    while (sfh_dpi_venue_frames() < 1) @(posedge clk);
    repeat (300) @(posedge clk);
    sfh_dpi_venue_set_limit(2);
    knob("resume", 1);
    finish_run(250);

    if (u_sb.request_log.size() > 0 && u_sb.lost_log.size() > 0)
      $display("window_near_top: first request %h+%0d at %0d, first LOST %h+%0d at %0d",
               u_sb.request_log[0].first, u_sb.request_log[0].count, u_sb.request_log[0].cycle,
               u_sb.lost_log[0].first, u_sb.lost_log[0].length, u_sb.lost_log[0].cycle);
    if (sfh_dpi_venue_next_seq() != 64'hFFFF_FFFF_FFFF_FFFF)
      fail($sformatf("the venue ends at %h", sfh_dpi_venue_next_seq()));
    if (u_sb.n_requests == 0 || u_sb.request_log[0].first != lost_first || u_sb.request_log[0].count != 4)
      fail($sformatf("no gap request for the loss %h+4", lost_first));
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("LOST record %h+%0d for a gap answered in full", u_sb.lost_log[0].first,
                     u_sb.lost_log[0].length));
  endtask

  // The life bound is counted from the first cycle the request is offered, taken as the end of
  // B-wait because no other request is due then.
  task automatic test_gap_sink_never_ready();
    longint unsigned due, life, deadline, bwait;
    gap_setup(8, 10);
    gap_ready_ppm = 0;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{20, 500, 1};
    u_agent.mode = AG_FULL;
    bring_up();
    bwait = sfh_dpi_cfg_read(SFH_REG_BWAIT);
    life = longint'(sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT)) * (sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT) + 1) +
        LIFE_BOUND_SLACK;
    start_traffic();
    deadline = cycle + 50000;
    while (u_sb.request_log.size() == 0 && cycle < deadline) @(posedge clk);
    if (u_sb.request_log.size() == 0) begin
      fail("no gap request was offered");
      return;
    end
    due = u_sb.request_log[0].cycle;
    $display("gap_sink_never_ready: request %0d+%0d offered at %0d", u_sb.request_log[0].first,
             u_sb.request_log[0].count, due);
    wait_for("LOST record", COUNT_LOST, 1, 10 * life);
    if (u_sb.lost_log.size() == 0) return;
    $display("gap_sink_never_ready: request offered at %0d, LOST record at %0d, %0d cycles, limit %0d",
             due, u_sb.lost_log[0].cycle, u_sb.lost_log[0].cycle - due, life);
    if (u_sb.lost_log[0].cycle > due + life)
      fail($sformatf("LOST record %0d cycles after the first request fell due, limit %0d",
                     u_sb.lost_log[0].cycle - due, life));
    finish_run(80);

    find_line_a_holes();
    if (hole_first.size() != 1) fail($sformatf("%0d losses on line A, one planned", hole_first.size()));
    else begin
      if (due > hole_beat[0] + bwait + BWAIT_SLACK)
        fail($sformatf("first request offered %0d cycles after the frame revealing the loss",
                       due - hole_beat[0]));
      if (u_sb.lost_log[0].first != hole_first[0] || u_sb.lost_log[0].length != hole_end[0] - hole_first[0])
        fail($sformatf("LOST %0d+%0d for the loss %0d to %0d", u_sb.lost_log[0].first,
                       u_sb.lost_log[0].length, hole_first[0], hole_end[0] - 1));
    end
    if (u_sb.n_requests != 0 || u_sb.request_log.size() != 1)
      fail($sformatf("%0d requests offered and %0d accepted on a sink that never accepts",
                     u_sb.request_log.size(), u_sb.n_requests));
  endtask

  // Line A's copy of a frame with one unknown-type and one unknown-locator message has a bad FCS
  // and goes cut-through. Line B delivers the frame 150 cycles later.
  task automatic test_unknown_in_bad_cut();
    longint unsigned marked_first = 0, marked_count = 0;
    bit rolled_back = 1'b0;
    venue_directed(16, 1'b1);
    knob("lag_b", 150);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("min_msgs", 4);
    knob("mark_frame", UNKNOWN_PAIR_FRAME + 1);
    plan(UNKNOWN_PAIR_FRAME, PLAN_CORRUPT_A, CORRUPT_FCS);
    expect_tail = 1'b1;
    bring_up();
    start_traffic();
    finish_run(40);

    foreach (u_sb.bad_frames[i])
      if (u_sb.bad_frames[i].line == 0) begin
        marked_first = u_sb.bad_frames[i].first;
        marked_count = u_sb.bad_frames[i].count;
      end
    foreach (bad_verdict_firsts[i])
      if (bad_verdict_firsts[i] >= marked_first && bad_verdict_firsts[i] < marked_first + marked_count)
        rolled_back = 1'b1;
    $display("unknown_in_bad_cut: line A bad copy %0d+%0d, %0d bad VERDICT records, model counts A %0d %0d, B %0d %0d",
             marked_first, marked_count, bad_verdict_firsts.size(), u_sb.line_unknown_type[0],
             u_sb.line_unknown_loc[0], u_sb.line_unknown_type[1], u_sb.line_unknown_loc[1]);
    if (u_sb.line_verdicts[0][SFH_LC_BAD_FCS] != 1 || !rolled_back)
      fail("line A's bad copy of the marked frame was not rolled back by a bad VERDICT");
    if (u_sb.line_unknown_type[1] != 1 || u_sb.line_unknown_loc[1] != 1)
      fail("line B's good copy does not hold one unknown-type and one unknown-locator message");
    check_counter_value("line A UNKNOWN_TYPE", 1'b0, 0, SFH_LC_UNKNOWN_TYPE, u_sb.line_unknown_type[0]);
    check_counter_value("line A UNKNOWN_LOC", 1'b0, 0, SFH_LC_UNKNOWN_LOC, u_sb.line_unknown_loc[0]);
    check_counter_value("line B UNKNOWN_TYPE", 1'b0, 1, SFH_LC_UNKNOWN_TYPE, u_sb.line_unknown_type[1]);
    check_counter_value("line B UNKNOWN_LOC", 1'b0, 1, SFH_LC_UNKNOWN_LOC, u_sb.line_unknown_loc[1]);
  endtask

  // one source frame of up to max_msgs messages, ending at or below end_seq, pause cycles after the
  // previous one, dropped on both lines when drop is set
  task automatic send_frame(input longint unsigned end_seq, input int unsigned max_msgs,
                            input int unsigned pause, input bit drop = 1'b0);
    longint unsigned frames = sfh_dpi_venue_frames();
    longint unsigned left = end_seq - sfh_dpi_venue_next_seq();
    int unsigned size = left < max_msgs ? int'(left) : max_msgs;
    repeat (pause) @(posedge clk);
    knob("min_msgs", size);
    knob("max_msgs", size);
    if (drop) sfh_dpi_venue_plan(frames, PLAN_DROP, 0);
    sfh_dpi_venue_set_limit(frames + 1);
    if (lines_on) knob("resume", 1);
    else start_traffic();
    while (sfh_dpi_venue_frames() <= frames) @(posedge clk);
  endtask

  function automatic bit in_lost(input longint unsigned seq);
    foreach (u_sb.lost_log[i])
      if (seq >= u_sb.lost_log[i].first && seq < u_sb.lost_log[i].first + u_sb.lost_log[i].length)
        return 1'b1;
    return 1'b0;
  endfunction

  // A feed of 300 messages ends with no gap open, then both lines lose 9,028, so the first frame
  // after the loss would move expected past C + 8192 on its own gap. Line A goes on to 10,400
  // past the session start.
  task automatic test_window_jump_no_gap();
    longint unsigned jump_first = JUMP_SESSION_START + 300;
    longint unsigned jump_end = jump_first + JUMP_LOSS;
    longint unsigned feed_end = JUMP_SESSION_START + 10400;
    int unsigned later_frames = 0, committed = 0, silent = 0, later_lost = 0;
    int unsigned lost = 0, filled = 0, missing = 0;
    bit placed = 1'b1;
    bit covered[longint unsigned];
    logic [31:0] lo, hi, commit_lo, status;
    venue_directed(6, 1'b0);
    knob("first_seq", JUMP_SESSION_START);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("empty_ppm", 900000);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{30, 4000, 1};
    expect_tail = 1'b1;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 200;
    u_agent.delay_max = 800;
    bring_up();

    while (sfh_dpi_venue_next_seq() < jump_first) send_frame(jump_first, 5, 40);
    repeat (500) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_STATUS, status);
    if (lo != jump_first[31:0] || commit_lo != jump_first[31:0] ||
        status[SFH_STATUS_OPEN_GAPS_LSB+:3] != 0)
      fail($sformatf("before the loss EXPECTED_LO reads %0d, COMMIT_LO %0d, %0d gaps open, expected %0d",
                     lo, commit_lo, status[SFH_STATUS_OPEN_GAPS_LSB+:3], jump_first));

    // the loss, then line A alone
    while (sfh_dpi_venue_next_seq() < jump_end) send_frame(jump_end, 100, 0, 1'b1);
    for (int f = 0; f < 4; f++) send_frame(feed_end, 10, 60);
    while (sfh_dpi_venue_next_seq() < feed_end) send_frame(feed_end, 40, 1500);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    wait_quiet(2000);

    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    $display("window_jump_no_gap: loss %0d to %0d, feed ends at %0d, EXPECTED %0d, %0d LOST, %0d requests",
             jump_first, jump_end - 1, feed_end, {hi, lo}, u_sb.kind_count[SFH_RK_LOST], u_sb.n_requests);
    if (sfh_dpi_venue_next_seq() != feed_end)
      fail($sformatf("the venue ends at %0d, not %0d", sfh_dpi_venue_next_seq(), feed_end));
    if ({hi, lo} != feed_end)
      fail($sformatf("EXPECTED reads %0d after the feed, which ends at %0d", {hi, lo}, feed_end));
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, 0);

    // line A carries no number of the loss, so every message it carries is kept and passed on
    check_counter_value("line A MESSAGES", 1'b0, 0, SFH_LC_MESSAGES, u_sb.line_messages[0]);

    // every message after the loss committed, or without a record by the model, or lost
    foreach (u_sb.frames[i]) begin
      if (u_sb.frames[i].line != 0 || u_sb.frames[i].verdict != 0 || u_sb.frames[i].first < jump_end)
        continue;
      later_frames++;
      for (longint unsigned s = u_sb.frames[i].first; placed && s < u_sb.frames[i].first + u_sb.frames[i].count;
           s++) begin
        int has_record, symbol;
        longint unsigned value;
        if (in_lost(s)) begin
          later_lost++;
          continue;
        end
        if (sfh_dpi_expect(s, has_record, symbol, value) != SFH_M_OK) begin
          fail($sformatf("the model cannot place seq %0d", s));
          placed = 1'b0;
          break;
        end
        if (!has_record) silent++;
        else if (u_sb.entries.exists(s)) committed++;
        else fail($sformatf("seq %0d of a line A frame after the loss has no final record", s));
      end
    end

    // the loss lost or filled
    for (longint unsigned s = jump_first; s < jump_end; s++) if (in_lost(s)) covered[s] = 1'b1;
    lost = covered.size();
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].verdict == 0 && !u_sb.frames[i].snapshot)
        for (longint unsigned s = u_sb.frames[i].first; s < u_sb.frames[i].first + u_sb.frames[i].count;
             s++)
          if (s >= jump_first && s < jump_end && !covered.exists(s)) begin
            covered[s] = 1'b1;
            filled++;
          end
    missing = JUMP_LOSS - covered.size();
    $display("window_jump_no_gap: %0d line A frames after the loss, %0d messages committed, %0d with no record, %0d lost",
             later_frames, committed, silent, later_lost);
    $display("window_jump_no_gap: of the loss %0d lost, %0d filled, %0d neither", lost, filled, missing);
    if (later_frames < 30) fail($sformatf("%0d good line A frames after the loss, 30 sent", later_frames));
    if (missing != 0) fail($sformatf("%0d messages of the loss neither reported lost nor filled", missing));

    // a loss reported lost was taken by the window limit, since every request is answered in full
    expect_window = lost != 0;
    end_checks();
  endtask

  // Gap 1 (five messages) is requested and not answered while line A runs on to 8,140 past the
  // session start. Frame F then reveals gap 2 (200 messages) and ends past C + 8192. The upper half
  // of gap 2 comes on the recovery stream 150 cycles after F, gap 1 700 cycles after F, and line A
  // goes on 1,600 cycles after F. The rest of gap 2 is answered in full.
  task automatic test_window_gap_past_oldest();
    longint unsigned gap1_first = OLDEST_SESSION_START + 40;
    longint unsigned gap2_first = OLDEST_SESSION_START + 8140;
    longint unsigned f_first = OLDEST_SESSION_START + 8340;
    longint unsigned f_end = f_first + 40;
    longint unsigned f_cycle, upper_fill = 0;
    bit f_seen = 1'b0;
    logic [31:0] commit_lo, expected_lo;
    int rc;
    venue_directed(10, 1'b0);
    knob("first_seq", OLDEST_SESSION_START);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("empty_ppm", 700000);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{1000, 4000000, 0};
    expect_tail = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 300;
    u_agent.script_sizes.push_back(1);
    u_agent.script_order.push_back(0);
    u_agent.script_styles.push_back(AS_NEVER);
    bring_up();

    while (sfh_dpi_venue_next_seq() < gap1_first) send_frame(gap1_first, 5, 40);
    send_frame(gap1_first + 5, 5, 0, 1'b1);
    while (sfh_dpi_venue_next_seq() < gap2_first) send_frame(gap2_first, 700, 800);
    while (sfh_dpi_venue_next_seq() < f_first) send_frame(f_first, 100, 0, 1'b1);
    send_frame(f_end, 40, 200);
    f_cycle = cycle;

    // recovery frames, then line A again
    repeat (150) @(posedge clk);
    rc = sfh_dpi_venue_build_retx(gap2_first + 100, 100, 100);
    if (rc <= 0) fail($sformatf("venue cannot build the upper half of gap 2 (code %0d)", rc));
    while (cycle < f_cycle + 700) @(posedge clk);
    rc = sfh_dpi_venue_build_retx(gap1_first, 5, 5);
    if (rc <= 0) fail($sformatf("venue cannot build gap 1 (code %0d)", rc));
    while (cycle < f_cycle + 1600) @(posedge clk);
    while (sfh_dpi_venue_next_seq() < f_end + 200) send_frame(f_end + 200, 5, 40);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    wait_quiet(2000);

    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_EXPECTED_LO, expected_lo);
    foreach (u_sb.frames[i]) begin
      if (u_sb.frames[i].verdict != 0) continue;
      if (u_sb.frames[i].line == 0 && u_sb.frames[i].first == f_first && u_sb.frames[i].count == 40)
        f_seen = 1'b1;
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].first >= gap2_first + 100 &&
          u_sb.frames[i].first < f_first)
        upper_fill += u_sb.frames[i].count;
    end
    $display("window_gap_past_oldest: gaps at %0d and %0d, F %0d to %0d, COMMIT_LO %0d, EXPECTED_LO %0d",
             gap1_first, gap2_first, f_first, f_end - 1, commit_lo, expected_lo);
    foreach (u_sb.lost_log[i])
      $display("window_gap_past_oldest: LOST %0d+%0d at %0d", u_sb.lost_log[i].first,
               u_sb.lost_log[i].length, u_sb.lost_log[i].cycle);
    if (u_sb.request_log.size() == 0 || u_sb.request_log[0].first != gap1_first ||
        u_sb.request_log[0].count != 5)
      fail($sformatf("the first gap request is not for gap 1, %0d+5", gap1_first));
    if (!f_seen) fail($sformatf("no good line A frame %0d+40", f_first));
    if (upper_fill < 100)
      fail($sformatf("%0d messages of the upper half of gap 2 on the recovery stream", upper_fill));
    if (commit_lo != expected_lo)
      fail($sformatf("COMMIT_LO reads %0d with nothing open, EXPECTED_LO %0d", commit_lo, expected_lo));

    // gap 2 is answered in full and no gap can time out, so only the window limit can take gap 1
    foreach (u_sb.lost_log[i])
      if (u_sb.lost_log[i].first < gap1_first ||
          u_sb.lost_log[i].first + u_sb.lost_log[i].length > gap1_first + 5)
        fail($sformatf("LOST %0d+%0d outside gap 1", u_sb.lost_log[i].first, u_sb.lost_log[i].length));
    expect_window = u_sb.kind_count[SFH_RK_LOST];
    end_checks();
  endtask

  // beats of the frame a line is receiving, from its IPv4 total length, 0 until that is in
  function automatic int unsigned receiving_beats(input int line);
    int unsigned ip = 14, length;
    if (frame_bytes[line].size() > 14 && frame_bytes[line][12] == 8'h81 && frame_bytes[line][13] == 8'h00)
      ip = 18;
    if (!frame_open[line] || frame_bytes[line].size() < ip + 4) return 0;
    length = ip + {frame_bytes[line][ip+2], frame_bytes[line][ip+3]};
    if (length < 60) length = 60;
    return (length + 7) / 8;
  endfunction

  // Gap 1 (20 ordinary messages) is requested and held while line A runs on to 8,140 past the
  // session start and then loses 200 messages. The recovery stream carries gap 1 in one frame, and
  // frame F, which ends past C + 8192, ends 0 to 60 cycles after the fill. Line A goes on 3,000
  // cycles after the fill, and every later request is answered in full.
  task automatic test_window_fill_in_flight();
    longint unsigned gap1_first = FLIGHT_SESSION_START + 40;
    longint unsigned gap2_first = FLIGHT_SESSION_START + 8140;
    longint unsigned f_first = FLIGHT_SESSION_START + 8340;
    longint unsigned f_end = f_first + 40;
    longint unsigned feed_end = FLIGHT_SESSION_START + 8740;
    longint unsigned session, start, f_last, fill_last = 0, f_seen_last = 0, reach;
    int unsigned fill_beats, f_beats, offset, asked_frames = 0, wrong = 0;
    bit f_asked = 1'b0, placed = 1'b1;
    bit filled[longint unsigned];
    logic [31:0] lo, hi, commit_lo, commit_hi;
    int rc;
    venue_directed(10, 1'b0);
    knob("first_seq", FLIGHT_SESSION_START);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("empty_ppm", 700000);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{30, 4000000, 0};
    expect_tail = 1'b1;
    keep_final_records = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.script_sizes.push_back(1);
    u_agent.script_order.push_back(0);
    u_agent.script_styles.push_back(AS_NEVER);

    // Answers draw their frame sizes from the venue, so they are built after the last line A
    // frame. Every build then sends the same messages.
    u_agent.delay_min = 1000;
    bring_up();

    while (sfh_dpi_venue_next_seq() < gap1_first) send_frame(gap1_first, 5, 40);
    knob("empty_ppm", 0);
    send_frame(gap1_first + 20, 20, 0, 1'b1);
    knob("empty_ppm", 700000);
    while (sfh_dpi_venue_next_seq() < gap2_first) send_frame(gap2_first, 700, 800);
    while (sfh_dpi_venue_next_seq() < f_first) send_frame(f_first, 100, 0, 1'b1);
    repeat (1000) @(posedge clk);
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_COMMIT_HI, commit_hi);
    if ({hi, lo} != gap2_first || {commit_hi, commit_lo} != gap1_first)
      fail($sformatf("before the fill EXPECTED reads %0d and COMMIT %0d, expected %0d and %0d",
                     {hi, lo}, {commit_hi, commit_lo}, gap2_first, gap1_first));
    if (u_sb.request_log.size() != 1 || u_sb.request_log[0].first != gap1_first ||
        u_sb.request_log[0].count != 20)
      fail($sformatf("%0d gap requests before the fill, one for %0d+20 expected", u_sb.request_log.size(),
                     gap1_first));
    if (!sfh_dpi_session_started(session, start)) begin
      fail("the model has no session before the fill");
      return;
    end

    // the fill up to its last beat
    rc = sfh_dpi_venue_build_exact(2, session, gap1_first, 20);
    if (rc != 1) fail($sformatf("venue cannot build gap 1 in one frame (code %0d)", rc));
    fill_beats = 0;
    while (fill_beats == 0) begin
      @(negedge clk);
      fill_beats = receiving_beats(2);
    end
    while (frame_bytes[2].size() < 8 * (fill_beats - 2)) @(negedge clk);
    r_on = 1'b0;
    while (s_r_tvalid) @(negedge clk);
    if (frame_bytes[2].size() != 8 * (fill_beats - 1))
      fail($sformatf("the fill holds %0d bytes before its last beat, %0d beats expected",
                     frame_bytes[2].size(), fill_beats));

    // The last beat of the fill waits until F's length is known, then goes out so that F ends
    // the drawn number of cycles later. A short F leaves less room than 60 cycles.
    send_frame(f_end, 40, 0);
    f_beats = 0;
    while (f_beats == 0) begin
      @(negedge clk);
      f_beats = receiving_beats(0);
    end
    f_last = frame_first_beat[0] + f_beats - 1;
    reach = f_last - cycle - 1;
    offset = $urandom_range(reach < FLIGHT_OFFSET_MAX ? int'(reach) : FLIGHT_OFFSET_MAX, 0);
    $display("window_fill_in_flight: F ends %0d cycles after the fill, drawn from 0 to %0d", offset,
             reach < FLIGHT_OFFSET_MAX ? reach : FLIGHT_OFFSET_MAX);
    while (cycle < f_last - offset - 1) @(negedge clk);
    r_on = 1'b1;
    while (cycle <= f_last + 1) @(posedge clk);

    foreach (u_sb.frames[i]) begin
      if (u_sb.frames[i].verdict != 0) continue;
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].first == gap1_first && u_sb.frames[i].count == 20)
        fill_last = u_sb.frames[i].last_beat;
      if (u_sb.frames[i].line == 0 && u_sb.frames[i].first == f_first && u_sb.frames[i].count == 40)
        f_seen_last = u_sb.frames[i].last_beat;
    end
    $display("window_fill_in_flight: fill %0d+20 ends at %0d, F %0d+40 ends at %0d", gap1_first,
             fill_last, f_first, f_seen_last);
    if (fill_last == 0 || f_seen_last == 0) fail("the fill or F is missing from the good frames");
    else if (f_seen_last != fill_last + offset)
      fail($sformatf("F ends %0d cycles after the fill, %0d planned", longint'(f_seen_last) -
                     longint'(fill_last), offset));

    // line A again
    while (cycle < fill_last + 3000) @(posedge clk);
    while (sfh_dpi_venue_next_seq() < feed_end) send_frame(feed_end, 40, 60);
    sfh_dpi_venue_set_limit(sfh_dpi_venue_frames());
    wait_quiet(2000);

    // every request is answered in full and none can time out, so nothing is lost
    expect_window = 0;
    foreach (u_sb.lost_log[i])
      fail($sformatf("LOST %0d+%0d at cycle %0d", u_sb.lost_log[i].first, u_sb.lost_log[i].length,
                     u_sb.lost_log[i].cycle));
    end_checks();

    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    apb_read(SFH_REG_COMMIT_LO, commit_lo);
    apb_read(SFH_REG_COMMIT_HI, commit_hi);
    if (sfh_dpi_venue_next_seq() != feed_end)
      fail($sformatf("the venue ends at %0d, not %0d", sfh_dpi_venue_next_seq(), feed_end));
    if ({hi, lo} != feed_end || {commit_hi, commit_lo} != feed_end)
      fail($sformatf("after the feed EXPECTED reads %0d and COMMIT %0d, expected %0d", {hi, lo},
                     {commit_hi, commit_lo}, feed_end));

    // a line A frame past the loss whose whole range was asked for again was dropped
    foreach (u_sb.frames[i]) begin
      bit asked = 1'b0;
      if (u_sb.frames[i].line != 0 || u_sb.frames[i].verdict != 0 || u_sb.frames[i].count == 0 ||
          u_sb.frames[i].first < gap2_first)
        continue;
      foreach (u_sb.request_log[r])
        if (u_sb.request_log[r].first <= u_sb.frames[i].first &&
            u_sb.frames[i].first + u_sb.frames[i].count <= u_sb.request_log[r].first + u_sb.request_log[r].count)
          asked = 1'b1;
      if (!asked) continue;
      asked_frames++;
      if (u_sb.frames[i].first == f_first) f_asked = 1'b1;
    end
    foreach (u_sb.frames[i])
      if (u_sb.frames[i].line == 2 && u_sb.frames[i].verdict == 0 && !u_sb.frames[i].snapshot &&
          u_sb.frames[i].first_beat > f_seen_last)
        for (longint unsigned s = u_sb.frames[i].first; s < u_sb.frames[i].first + u_sb.frames[i].count; s++)
          if (s >= f_first && s < f_end) filled[s] = 1'b1;
    foreach (u_sb.request_log[r])
      $display("window_fill_in_flight: request %0d+%0d attempt %0d at %0d", u_sb.request_log[r].first,
               u_sb.request_log[r].count, u_sb.request_log[r].attempt, u_sb.request_log[r].cycle);
    $display("window_fill_in_flight: %0d line A frames asked for again, %0d of F's messages filled",
             asked_frames, filled.size());
    if (!f_asked) fail($sformatf("F (%0d+40) was not asked for again as a gap", f_first));
    if (filled.size() != f_end - f_first)
      fail($sformatf("%0d of F's 40 messages came on the recovery stream", filled.size()));
    check_counter_value("line A DROPPED", 1'b0, 0, SFH_LC_DROPPED, asked_frames);
    check_counter_value("recovery DROPPED", 1'b0, 2, SFH_LC_DROPPED, 0);

    // every COMMITTED or REPLAY record carries a message the model commits, for its symbol
    foreach (kept_seqs[i]) begin
      int has_record, symbol;
      longint unsigned value;
      rc = sfh_dpi_expect(kept_seqs[i], has_record, symbol, value);
      if (rc != SFH_M_OK) begin
        placed = 1'b0;
        fail($sformatf("the model cannot place the record of seq %0d (code %0d)", kept_seqs[i], rc));
        break;
      end
      if (!has_record || symbol != kept_symbols[i] || value != kept_values[i]) begin
        wrong++;
        if (wrong == 1)
          fail($sformatf("record of seq %0d for sym %0d value %h, model %s sym %0d value %h",
                         kept_seqs[i], kept_symbols[i], kept_values[i],
                         has_record ? "commits" : "has no record for", symbol, value));
      end
    end
    $display("window_fill_in_flight: %0d COMMITTED and REPLAY records, %0d wrong", kept_seqs.size(),
             wrong);
    if (placed && kept_seqs.size() == 0) fail("no COMMITTED or REPLAY record");
  endtask

  `SFH_TOP_TEST(fill_out_of_order)
  `SFH_TOP_TEST(session_start_high)
  `SFH_TOP_TEST(window_trigger_frame)
  `SFH_TOP_TEST(window_near_top)
  `SFH_TOP_TEST(gap_sink_never_ready)
  `SFH_TOP_TEST(unknown_in_bad_cut)
  `SFH_TOP_TEST(fill_straddle_delivered)
  `SFH_TOP_TEST(window_jump_no_gap)
  `SFH_TOP_TEST(window_gap_past_oldest)
  `SFH_TOP_TEST(window_fill_in_flight)
`ifndef SFH_NO_LINEB
  `SFH_TOP_TEST(fill_straddle_lineb)
`endif
