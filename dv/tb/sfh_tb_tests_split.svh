  // split gaps: the middle of one gap filled while other gaps are open below or above it
  localparam int unsigned SPLIT_GAPS = 3;
  localparam int unsigned SPLIT_FIRST_DROP = 10;
  localparam int unsigned SPLIT_DROP_STRIDE = 6;
  localparam int unsigned SPLIT_DROP_FRAMES = 3;
  localparam int unsigned SPLIT_FRAMES = 80;
  localparam int unsigned SPLIT_BWAIT = 100;
  localparam longint unsigned SPLIT_WAIT = 20000;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    int unsigned     entry;
  } split_gap_t;

  function automatic int unsigned split_open_gaps(input logic [31:0] status);
    return status[SFH_STATUS_OPEN_GAPS_LSB+:SFH_OPEN_GAPS_W];
  endfunction

  task automatic split_wait_open(input int unsigned target, input string what);
    logic [31:0] status;
    longint unsigned deadline = cycle + SPLIT_WAIT;
    do begin
      repeat (16) @(posedge clk);
      apb_read(SFH_REG_STATUS, status);
    end while (split_open_gaps(
        status
    ) != target && cycle < deadline);
    if (split_open_gaps(status) != target)
      fail($sformatf(
           "%0d gap entries open %0d cycles after %s, %0d expected", split_open_gaps(status), SPLIT_WAIT, what, target));
    else $display("[%0d] split: %0d gap entries open after %s", cycle, target, what);
  endtask

  // one recovery frame holding exactly the range
  task automatic split_send(input longint unsigned first, input longint unsigned count, input string what);
    int rc = sfh_dpi_venue_build_exact(2, u_agent.session_now, first, count);
    if (rc != 1)
      fail($sformatf("venue cannot build %s %0d+%0d as one recovery frame (code %0d)", what, first, count, rc));
    else $display("[%0d] split: %s %0d+%0d sent", cycle, what, first, count);
  endtask

  // Three gaps open in entries 0 to 2 with no answer. The middle third of gap split_at is filled,
  // so its upper part takes entry 3. One frame then fills that upper part, the delivered numbers
  // above it and the whole gap above it, which closes both, and the rest is filled at last. The
  // keep intervals of that frame must follow the order of the gaps, and each part must be filled
  // exactly as the model says, with no retry, no loss and no frame dropped.
  task automatic split_run(input string name, input int unsigned split_at);
    split_gap_t gaps[$];
    longint unsigned deadline, third, upper_first, span_end;
    logic [31:0] value;
    venue_directed(8, 1'b0);
    knob("min_msgs", 2);
    knob("max_msgs", 2);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    for (int g = 0; g < SPLIT_GAPS; g++)
      for (int f = 0; f < SPLIT_DROP_FRAMES; f++) plan(SPLIT_FIRST_DROP + g * SPLIT_DROP_STRIDE + f, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{SPLIT_BWAIT, 20000, 2};
    expect_tail = 1'b1;
    u_agent.mode = AG_NEVER;
    u_agent.delay_min = 300;
    u_agent.delay_max = 300;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(SPLIT_FRAMES);

    // the first requests of the three gaps
    deadline = cycle + SPLIT_WAIT;
    while (gaps.size() < SPLIT_GAPS && cycle < deadline) begin
      @(posedge clk);
      gaps.delete();
      foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].attempt == 0) begin
        split_gap_t g;
        g.first = u_sb.request_log[i].first;
        g.count = u_sb.request_log[i].count;
        g.entry = u_sb.request_log[i].entry;
        gaps.push_back(g);
      end
    end
    gaps.sort with (item.first);
    foreach (gaps[i]) $display("split: gap %0d in entry %0d, %0d+%0d", i, gaps[i].entry, gaps[i].first, gaps[i].count);
    if (gaps.size() != SPLIT_GAPS) begin
      fail($sformatf("%0d first gap requests, the case needs %0d", gaps.size(), SPLIT_GAPS));
      return;
    end
    foreach (gaps[i])
      if (gaps[i].entry != i || gaps[i].count < 3) begin
        fail($sformatf(
             "gap %0d+%0d in entry %0d, the case needs entry %0d and three numbers or more",
             gaps[i].first,
             gaps[i].count,
             gaps[i].entry,
             i
             ));
        return;
      end
    split_wait_open(SPLIT_GAPS, "the third request");

    // split, then the upper part and the gap above it in one frame
    third = gaps[split_at].count / 3;
    split_send(gaps[split_at].first + third, gaps[split_at].count - 2 * third, "middle fill");
    split_wait_open(SPLIT_GAPS + 1, "the middle fill");
    upper_first = gaps[split_at].first + gaps[split_at].count - third;
    span_end = gaps[split_at+1].first + gaps[split_at+1].count;
    split_send(upper_first, span_end - upper_first, "upper part and the gap above");
    split_wait_open(SPLIT_GAPS - 1, "the fill of the upper part and the gap above");

    // the rest, and any later request answered whole
    split_send(gaps[split_at].first, third, "lower part");
    foreach (gaps[i]) if (i != split_at && i != split_at + 1) split_send(gaps[i].first, gaps[i].count, "gap");
    u_agent.mode = AG_FULL;
    finish_run(SPLIT_FRAMES);

    foreach (gaps[i])
      for (longint unsigned s = gaps[i].first; s < gaps[i].first + gaps[i].count; s++)
        if (!u_sb.entries.exists(s))
          fail($sformatf("seq %0d of the loss %0d+%0d has no final record", s, gaps[i].first, gaps[i].count));
    $display("%s: %0d requests, %0d retries, %0d LOST records", name, u_sb.n_requests, u_sb.n_retries,
             u_sb.kind_count[SFH_RK_LOST]);
    if (u_sb.n_requests != SPLIT_GAPS || u_sb.n_retries != 0)
      fail($sformatf(
           "%0d requests and %0d retries, every part was filled long before REQ_TIMEOUT", u_sb.n_requests, u_sb.n_retries
           ));
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records, every part was filled", u_sb.kind_count[SFH_RK_LOST]));
    check_counter_value("recovery DUPLICATE", 1'b0, 2, SFH_LC_DUPLICATE, 0);
    check_counter_value("recovery DROPPED", 1'b0, 2, SFH_LC_DROPPED, 0);
    check_counter_value("NO_ENTRY", 1'b1, 0, SFH_BC_NO_ENTRY, 0);
    read_block_counter(SFH_BC_GAPS, value);
    if (value != SPLIT_GAPS) fail($sformatf("GAPS reads %0d, %0d gaps were opened", value, SPLIT_GAPS));
  endtask

  task automatic test_split_gap_below_open_gaps();
    split_run("split_gap_below_open_gaps", 0);
  endtask

  task automatic test_split_gap_between_open_gaps();
    split_run("split_gap_between_open_gaps", 1);
  endtask

  `SFH_TOP_TEST(split_gap_below_open_gaps)
  `SFH_TOP_TEST(split_gap_between_open_gaps)
