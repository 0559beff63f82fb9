  // venue plans and corruption kinds of sfh_venue.h used below
  localparam int CAMPAIGN_PLAN_CORRUPT_BOTH = 7;
  localparam int CAMPAIGN_KINDS = 17;
  localparam int CAMPAIGN_KIND_UNUSED = 15;
  localparam int CAMPAIGN_FRAMES = 800;
  localparam int CAMPAIGN_PROBE_FRAMES = 40;
  localparam longint unsigned CAMPAIGN_STALL_LIMIT = 2048;

  // recovery stream watch: the longest run of cycles with a beat offered and s_r_tready low
  bit r_watch = 1'b0;
  longint unsigned r_stall_run = 0;
  longint unsigned r_stall_worst = 0;

  always @(posedge clk)
    if (r_watch && s_r_tvalid && !s_r_tready) begin
      r_stall_run++;
      if (r_stall_run > r_stall_worst) r_stall_worst = r_stall_run;
    end else r_stall_run = 0;

  // recovery corruption: never two answers in a row, so a retry always gets a clean copy
  bit r_corrupt_on = 1'b0;
  int unsigned r_answers_seen = 0;
  bit r_corrupt_pending = 1'b0;

  always @(posedge clk)
    if (r_corrupt_on && u_agent.answers != r_answers_seen) begin
      r_answers_seen = u_agent.answers;
      if (r_corrupt_pending) r_corrupt_pending = 1'b0;
      else if ($urandom_range(1) == 1) begin
        int kind;
        do kind = $urandom_range(CAMPAIGN_KINDS - 1); while (kind == CAMPAIGN_KIND_UNUSED);
        sfh_dpi_venue_r_corrupt_next(kind);
        r_corrupt_pending = 1'b1;
      end
    end

  function automatic int unsigned injected_on(input int line);
    int unsigned n = 0;
    for (int k = 0; k < CAMPAIGN_KINDS; k++) n += sfh_dpi_venue_injected(line, k);
    return n;
  endfunction

  // bad verdicts at the record port, by sequence number
  longint unsigned bad_verdict_cycle[longint unsigned];

  always @(posedge clk)
    if (monitors_on && m_rec_tvalid && m_rec_tready &&
        m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_VERDICT && !m_rec_tdata[SFH_REC_FV_LSB+47])
      bad_verdict_cycle[m_rec_tdata[SFH_REC_SEQ_LSB+:64]] = cycle;

  // line counters a corruption kind can end in, by the first failing check of the drop rules
  function automatic bit [15:0] kind_counters(input int line, input int kind);
    bit [15:0] group = line == 2 ? 16'h0 : 16'h1 << SFH_LC_GROUP_MISS;
    case (kind)
      0, 16: return 16'h1 << SFH_LC_BAD_FCS;
      1:
      return 16'h1 << SFH_LC_BAD_FCS | 16'h1 << SFH_LC_IP_HDR | 16'h1 << SFH_LC_IP_CSUM |
          16'h1 << SFH_LC_UDP_LEN | group;
      2, 14: return 16'h1 << SFH_LC_TRUNC;
      3, 9, 10, 11, 12: return 16'h1 << SFH_LC_IP_HDR;
      4: return 16'h1 << SFH_LC_IP_CSUM;
      5, 13: return 16'h1 << SFH_LC_UDP_LEN;
      6: return 16'h1 << SFH_LC_OVERRUN | 16'h1 << SFH_LC_COUNT;
      7: return 16'h1 << SFH_LC_COUNT;
      8: return group;
      default: return 16'h0;
    endcase
  endfunction

  // drop counters against the corruptions injected: exact where every kind has one counter
  task automatic check_injected_counters();
    for (int line = 0; line < 3; line++) begin
      int unsigned injected_total = 0, counted_total = 0;
      for (int k = 0; k < CAMPAIGN_KINDS; k++)
        if (kind_counters(line, k) != 0) injected_total += sfh_dpi_venue_injected(line, k);
      for (int c = SFH_LC_BAD_FCS; c <= SFH_LC_COUNT; c++) begin
        logic [31:0] value;
        int unsigned lower = 0, upper = 0;
        for (int k = 0; k < CAMPAIGN_KINDS; k++) begin
          bit [15:0] counters = kind_counters(line, k);
          int unsigned n = sfh_dpi_venue_injected(line, k);
          if (counters == 16'h1 << c) begin
            lower += n;
            upper += n;
          end else if (counters[c]) upper += n;
        end
        read_line_counter(line, c, value);
        counted_total += value;
        $display("line %0d counter %0d: %0d, injected %0d to %0d (%s)", line, c, value, lower,
                 upper, lower == upper ? "exact" : "bound");
        if (value < lower || value > upper)
          fail($sformatf(
               "line %0d counter %0d reads %0d, the corruptions injected give %0d to %0d",
               line,
               c,
               value,
               lower,
               upper
               ));
      end
      if (counted_total != injected_total)
        fail($sformatf(
             "line %0d drop counters sum to %0d, %0d corrupted frames injected",
             line,
             counted_total,
             injected_total
             ));
    end
  endtask

  // per-line message counters against the good frames seen, as bounds
  task automatic check_message_bounds(input longint unsigned delivered);
    logic [31:0] value;
    longint unsigned messages = 0, upper_messages = 0;
    for (int line = 0; line < 3; line++) begin
      longint unsigned bad_messages = 0, line_frames = 0;
      foreach (u_sb.bad_frames[i])
      if (u_sb.bad_frames[i].line == line) bad_messages += u_sb.bad_frames[i].count;
      foreach (u_sb.frames[i]) if (u_sb.frames[i].line == line) line_frames++;
      read_line_counter(line, SFH_LC_UNKNOWN_TYPE, value);
      if (value > u_sb.line_unknown_type[line] + bad_messages)
        fail($sformatf("line %0d UNKNOWN_TYPE reads %0d, at most %0d", line, value,
                       u_sb.line_unknown_type[line] + bad_messages));
      read_line_counter(line, SFH_LC_UNKNOWN_LOC, value);
      if (value > u_sb.line_unknown_loc[line] + bad_messages)
        fail($sformatf("line %0d UNKNOWN_LOC reads %0d, at most %0d", line, value,
                       u_sb.line_unknown_loc[line] + bad_messages));
      read_line_counter(line, SFH_LC_DUPLICATE, value);
      if (value > line_frames)
        fail($sformatf("line %0d DUPLICATE reads %0d after %0d frames", line, value, line_frames));
      read_line_counter(line, SFH_LC_RETIRED, value);
      if (value != 0) fail($sformatf("line %0d RETIRED reads %0d with one session", line, value));
      read_line_counter(line, SFH_LC_DROPPED, value);
      if (value != 0) fail($sformatf("line %0d DROPPED reads %0d with no loss declared", line, value));
      read_line_counter(line, SFH_LC_MESSAGES, value);
      messages += value;
      upper_messages += u_sb.line_messages[line] + bad_messages;
    end
    $display("MESSAGES over the three lines %0d, delivered %0d, at most %0d", messages, delivered,
             upper_messages);
    if (messages < delivered || messages > upper_messages)
      fail($sformatf("MESSAGES over the three lines sum to %0d, expected %0d to %0d", messages,
                     delivered, upper_messages));
  endtask

  // a tail of frames on line B alone, then on line A alone, must be delivered by that line
  longint unsigned probe_first[2];
  longint unsigned probe_end[2];

  task automatic note_probe_ranges(input longint unsigned start_frame);
    for (int w = 0; w <= 2; w++) begin
      while (sfh_dpi_venue_frames() < start_frame + w * CAMPAIGN_PROBE_FRAMES && !finished)
        @(posedge clk);
      if (w < 2) probe_first[w] = sfh_dpi_venue_next_seq();
      if (w > 0) probe_end[w-1] = sfh_dpi_venue_next_seq();
    end
  endtask

  task automatic check_probe_ranges();
    string names[2] = '{"line B", "line A"};
    for (int w = 0; w < 2; w++) begin
      $display("%s alone: seq %0d to %0d", names[w], probe_first[w], probe_end[w]);
      foreach (u_sb.request_log[i])
      if (u_sb.request_log[i].first < probe_end[w] &&
          u_sb.request_log[i].first + u_sb.request_log[i].count > probe_first[w])
        fail($sformatf(
             "gap request %0d+%0d inside the frames sent on %s alone",
             u_sb.request_log[i].first,
             u_sb.request_log[i].count,
             names[w]
             ));
    end
  endtask

  task automatic test_corruption_campaign();
    logic [31:0] value;
    longint unsigned session, start;
    int unsigned missing_kinds = 0;
    venue_directed(64, 1'b1);
    knob("lag_b", 100);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    knob("corrupt_a_ppm", 60000);
    knob("corrupt_b_ppm", 60000);
    knob("corrupt_mask", (1 << CAMPAIGN_KINDS) - 1 & ~(1 << CAMPAIGN_KIND_UNUSED));
    for (int f = 30; f < CAMPAIGN_FRAMES; f += 60)
      plan(f, (f / 60) % 2 ? PLAN_DROP : CAMPAIGN_PLAN_CORRUPT_BOTH, $urandom_range(8));
    for (int f = 0; f < CAMPAIGN_PROBE_FRAMES; f++) begin
      plan(CAMPAIGN_FRAMES + f, PLAN_B_ONLY, 0);
      plan(CAMPAIGN_FRAMES + CAMPAIGN_PROBE_FRAMES + f, PLAN_A_ONLY, 0);
    end
    expect_tail = 1'b1;
    r_idle_ppm = 100000;
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 200;
    u_agent.delay_max = 600;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{300, 4000, 3};
    bring_up();
    r_answers_seen = 0;
    r_corrupt_on = 1'b1;
    r_watch = 1'b1;
    start_traffic();
    sfh_dpi_venue_set_limit(CAMPAIGN_FRAMES + 2 * CAMPAIGN_PROBE_FRAMES);
    note_probe_ranges(CAMPAIGN_FRAMES);
    r_corrupt_on = 1'b0;
    wait_quiet(2000);
    r_watch = 1'b0;
    end_checks();

    $display("campaign: %0d recovery answers, %0d corrupted, longest s_r_tready low with a beat offered %0d cycles",
             u_agent.answers, injected_on(2), r_stall_worst);
    for (int k = 0; k < CAMPAIGN_KINDS; k++)
      $display("campaign: kind %0d injected A %0d B %0d recovery %0d", k,
               sfh_dpi_venue_injected(0, k), sfh_dpi_venue_injected(1, k),
               sfh_dpi_venue_injected(2, k));
    for (int k = 0; k < CAMPAIGN_KINDS; k++)
      if (k != CAMPAIGN_KIND_UNUSED && sfh_dpi_venue_injected(0, k) + sfh_dpi_venue_injected(1, k) == 0)
        missing_kinds++;
    if (missing_kinds != 0) fail($sformatf("%0d corruption kinds never reached line A or B", missing_kinds));
    if (injected_on(2) < 4) fail($sformatf("only %0d corrupted recovery answers", injected_on(2)));
    if (r_stall_worst > CAMPAIGN_STALL_LIMIT)
      fail($sformatf("s_r_tready low for %0d cycles with a beat offered", r_stall_worst));
    if (u_sb.n_requests == 0) fail("the campaign opened no real gap");
    if (u_sb.kind_count[SFH_RK_LOST] != 0)
      fail($sformatf("%0d LOST records, every gap had a clean answer", u_sb.kind_count[SFH_RK_LOST]));

    check_injected_counters();
    void'(sfh_dpi_session_started(session, start));
    check_message_bounds(sfh_dpi_venue_next_seq() - start);
    check_probe_ranges();
    read_block_counter(SFH_BC_LATE_FILLS, value);
    if (value != 0) fail($sformatf("LATE_FILLS reads %0d with no loss declared", value));
    read_block_counter(SFH_BC_NO_ENTRY, value);
    if (value != 0) fail($sformatf("NO_ENTRY reads %0d", value));
  endtask

  // bad verdict of a cut-through frame whose saved chain tail the scan pops before the verdict
  localparam int UNDO_X = 0;
  localparam int UNDO_Y = 1;
  localparam int UNDO_G1 = 10;
  localparam int UNDO_Y_FRAMES = 400;

  task automatic undo_phase(input int unsigned x_frames, input int unsigned long_msgs);
    int unsigned g2 = UNDO_G1 + 1 + x_frames;
    longint unsigned long_frame, fill_end;
    int unsigned bad_before;
    venue_directed(2, 1'b0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("cond_miss_ppm", 0);
    knob("heartbeat_ppm", 0);
    knob("idle_ppm", 0);
    plan(UNDO_G1, PLAN_DROP, 0);
    plan(g2, PLAN_DROP, 0);
    expect_tail = 1'b1;
    extra_addr = '{SFH_REG_BWAIT};
    extra_data = '{150};
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 400;
    u_agent.script_step = 300;
    u_agent.script_sizes = '{2};
    u_agent.script_order = '{1, 0};
    u_agent.script_styles = '{AS_FULL, AS_FULL};
    bring_up();

    // G1 on Y, x_frames of X post-gap, G2 on X, then Y alone until the long frame
    sfh_dpi_venue_frame_symbol(UNDO_G1, UNDO_Y);
    for (int f = UNDO_G1 + 1; f <= g2; f++) sfh_dpi_venue_frame_symbol(f, UNDO_X);
    for (int f = g2 + 1; f < g2 + UNDO_Y_FRAMES; f++) sfh_dpi_venue_frame_symbol(f, UNDO_Y);
    start_traffic();

    // the answer to G1 goes out second; the long X frame follows soon after its last beat
    while (u_agent.answers < 2 && cycle < traffic_start + 200000) @(posedge clk);
    do begin
      longint unsigned tdata;
      byte unsigned tkeep;
      bit tlast;
      bit [1:0] tuser;
      @(posedge clk);
      if (s_r_tvalid || sfh_dpi_venue_r_peek(tdata, tkeep, tlast, tuser) != 0) continue;
      break;
    end while (cycle < traffic_start + 200000);
    // one Y frame goes first, so the long frame starts after the last gap has closed
    fill_end = cycle;
    long_frame = sfh_dpi_venue_frames() + 1;
    if (long_frame >= g2 + UNDO_Y_FRAMES) fail("the fills came after the last Y frame");
    knob("max_msgs", long_msgs);
    sfh_dpi_venue_plan(long_frame, PLAN_CORRUPT_A, CORRUPT_FCS);
    sfh_dpi_venue_frame_symbol(long_frame, UNDO_X);
    bad_before = u_sb.bad_frames.size();
    bad_verdict_cycle.delete();
    while (sfh_dpi_venue_frames() <= long_frame) @(posedge clk);
    knob("max_msgs", 8);
    finish_run(long_frame + 40);

    $display("undo phase %0d X frames: G1 fill ends at %0d, long frame %0d built at %0d", x_frames,
             fill_end, long_frame, cycle);
    if (u_agent.answers < 2) fail("the two gaps were never answered");
    if (u_sb.bad_frames.size() <= bad_before) fail("the long frame with a bad FCS never arrived");
    foreach (u_sb.bad_frames[i])
    if (i >= bad_before) begin
      bit cut = bad_verdict_cycle.exists(u_sb.bad_frames[i].first);
      $display("undo phase: bad frame seq %0d+%0d, beats %0d to %0d, %s", u_sb.bad_frames[i].first,
               u_sb.bad_frames[i].count, u_sb.bad_frames[i].first_beat, u_sb.bad_frames[i].last_beat,
               cut ? $sformatf("bad VERDICT at %0d", bad_verdict_cycle[u_sb.bad_frames[i].first]) :
               "no VERDICT");
      if (i == bad_before && !cut) fail("the long frame with a bad FCS was not forwarded cut-through");
    end
    require_kind(SFH_RK_VERDICT, "VERDICT");
    require_kind(SFH_RK_COMMIT, "COMMIT");
    if (u_sb.n_requests < 3) fail("the bad long frame opened no gap of its own");
  endtask

  // the scan length and the bad frame length are swept, because the pop is not seen at the ports
  task automatic test_undo_after_scan_pop();
    int unsigned x_frames[5] = '{4, 8, 14, 20, 28};
    foreach (x_frames[k]) begin
      undo_phase(x_frames[k], 48);
      keep_phase_errors($sformatf("%0d X frames", x_frames[k]));
      plan_frame.delete();
      plan_kind.delete();
      plan_corrupt.delete();
    end
  endtask

  // locator table: two candidate sets per locator and the stash, placed by the host
  localparam int LOC_SETS = 512;
  localparam int LOC_WAYS = 4;
  localparam int LOC_STASH = 128;
  localparam int LOC_SYMBOLS = 4096;
  localparam int LOC_BATCH = 256;
  localparam int LOC_SETTLE = 128;
  localparam int LOC_MOVES = 256;
  localparam longint unsigned LOC_COVER_CYCLES = 80000;
  localparam int LOC_REWRITES = 64;

  logic [31:0] loc_key[LOC_SYMBOLS];
  logic [31:0] loc_index[LOC_SYMBOLS];
  int loc_owner[2][LOC_SETS][LOC_WAYS];
  int stash_owner[LOC_STASH];

  function automatic logic [8:0] loc_fold(input logic [31:0] x);
    return x[8:0] ^ x[17:9] ^ x[26:18] ^ {4'b0, x[31:27]};
  endfunction

  function automatic logic [8:0] loc_set(input int bank, input logic [31:0] key);
    return bank == 0 ? loc_fold(key) : loc_fold({key[15:0], key[31:16]} ^ 32'h5BD1E995);
  endfunction

  function automatic logic [31:0] way_index(input int bank, input int set, input int way);
    return 32'(bank) << 11 | 32'(set) << 2 | 32'(way);
  endfunction

  function automatic logic [31:0] stash_index(input int entry);
    return 32'h1 << 23 | 32'(entry) << 16;
  endfunction

  function automatic void occupy(input logic [31:0] index, input int symbol);
    if (index[23]) stash_owner[index[22:16]] = symbol;
    else loc_owner[index[11]][index[10:2]][index[1:0]] = symbol;
  endfunction

  task automatic loc_write(input logic [31:0] key, input logic [31:0] data, input logic [31:0] index);
    apb_write(SFH_REG_LOC_KEY, key);
    apb_write(SFH_REG_LOC_DATA, data);
    apb_write(SFH_REG_LOC_INDEX, index);
    apb_write(SFH_REG_LOC_CMD, 32'h1);
  endtask

  // a move writes the new place before it clears the old one
  task automatic move_locator(input int symbol, input logic [31:0] index);
    logic [31:0] old = loc_index[symbol];
    loc_write(loc_key[symbol], 32'h8000_0000 | 32'(symbol), index);
    occupy(index, symbol);
    loc_write(loc_key[symbol], 32'h0, old);
    occupy(old, -1);
    loc_index[symbol] = index;
  endtask

  // venue configuration with the locator commands held back
  task automatic configure_held_locators(output int held);
    int unsigned addr, data, key = 0, loc_data = 0;
    int unsigned ctrl = 0;
    int n = sfh_dpi_venue_apb_count();
    held = 0;
    foreach (loc_owner[b, s, w]) loc_owner[b][s][w] = -1;
    foreach (stash_owner[e]) stash_owner[e] = -1;
    for (int i = 0; i < n; i++) begin
      sfh_dpi_venue_apb_get(i, addr, data);
      case (addr)
        SFH_REG_CTRL: ctrl = data;
        SFH_REG_LOC_KEY: key = data;
        SFH_REG_LOC_DATA: loc_data = data;
        SFH_REG_LOC_INDEX: begin
          loc_key[loc_data[11:0]] = key;
          loc_index[loc_data[11:0]] = data;
        end
        SFH_REG_LOC_CMD: held++;
        // bands stay zero, which saves 4,096 table writes
        default: if (addr < SFH_REG_BAND_BASE) apb_write(16'(addr), data);
      endcase
    end
    apb_write(SFH_REG_CTRL, ctrl);
  endtask

  // every locator lies in one of its own candidate places
  function automatic int misplaced();
    int count = 0;
    for (int s = 0; s < LOC_SYMBOLS; s++)
      if (!loc_index[s][23] && loc_index[s][10:2] != loc_set(loc_index[s][11], loc_key[s])) count++;
    return count;
  endfunction

  // one relocation step: a locator moves into a free way of one of its sets, or into a free stash entry
  task automatic relocate_one(input int prefer, output bit moved);
    int bank, set, way, symbol = -1, entry = -1;
    moved = 1'b0;
    if (prefer >= 0) symbol = prefer;
    else begin
      // pick a locator with a free way in its other candidate set, else any locator for the stash
      for (int tries = 0; tries < 64 && symbol < 0; tries++) begin
        int s = $urandom_range(LOC_SYMBOLS - 1);
        for (int b = 0; b < 2 && symbol < 0; b++) begin
          if (!loc_index[s][23] && loc_index[s][11] == b) continue;
          for (int w = 0; w < LOC_WAYS; w++)
          if (loc_owner[b][loc_set(b, loc_key[s])][w] < 0) begin
            symbol = s;
            break;
          end
        end
      end
      if (symbol < 0) symbol = $urandom_range(LOC_SYMBOLS - 1);
    end
    for (int b = 0; b < 2 && !moved; b++) begin
      if (!loc_index[symbol][23] && loc_index[symbol][11] == b) continue;
      set = loc_set(b, loc_key[symbol]);
      for (int w = 0; w < LOC_WAYS && !moved; w++)
      if (loc_owner[b][set][w] < 0) begin
        move_locator(symbol, way_index(b, set, w));
        moved = 1'b1;
      end
    end
    if (moved || loc_index[symbol][23]) return;
    foreach (stash_owner[e]) if (stash_owner[e] < 0 && entry < 0) entry = e;
    if (entry < 0) return;
    move_locator(symbol, stash_index(entry));
    moved = 1'b1;
  endtask

  task automatic test_locators_under_traffic();
    int held, moves = 0, rewrites = 0;
    bit moved;
    logic [31:0] value;
    venue_directed(LOC_SYMBOLS, 1'b0);
    knob("symbol_walk", 1);
    knob("idle_ppm", 0);
    knob("max_msgs", 16);
    knob("unknown_loc_ppm", 1000000);
    knob("live_symbols", 1);
    // symbols wait long between messages here, and the test is about the table, not the tick range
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
    if (misplaced() != 0) fail($sformatf("%0d locators lie outside their candidate sets", misplaced()));
    start_traffic();

    // load in batches; a symbol gets traffic only once its locator write has completed
    for (int first = 0; first < LOC_SYMBOLS; first += LOC_BATCH) begin
      for (int s = first; s < first + LOC_BATCH; s++) begin
        loc_write(loc_key[s], 32'h8000_0000 | 32'(s), loc_index[s]);
        occupy(loc_index[s], s);
      end
      repeat (LOC_SETTLE) @(posedge clk);
      knob("live_symbols", first + LOC_BATCH);
      if (first == 0) knob("unknown_loc_ppm", 5000);
    end
    apb_read(SFH_REG_STATUS, value);
    $display("locators: %0d loaded by cycle %0d, stash holds %0d", LOC_SYMBOLS, cycle,
             LOC_STASH - stash_free());

    // moves of hot and random locators while their messages are looked up
    for (int s = 0; s < 4; s++) begin
      relocate_one(s, moved);
      moves += moved;
    end
    for (int tries = 0; tries < 4 * LOC_MOVES && moves < LOC_MOVES; tries++) begin
      relocate_one(-1, moved);
      moves += moved;
      repeat ($urandom_range(20)) @(posedge clk);
    end
    for (int k = 0; k < LOC_REWRITES; k++) begin
      int s = k < 4 ? k : $urandom_range(LOC_SYMBOLS - 1);
      loc_write(loc_key[s], 32'h8000_0000 | 32'(s), loc_index[s]);
      rewrites++;
    end
    if (misplaced() != 0) fail($sformatf("%0d locators moved outside their candidate sets", misplaced()));
    $display("locators: %0d moves and %0d rewrites done by cycle %0d", moves, rewrites, cycle);

    // run until every symbol has a final record
    begin
      longint unsigned deadline = cycle + LOC_COVER_CYCLES;
      while (u_sb.last_final_seq.size() < LOC_SYMBOLS && cycle < deadline) repeat (512) @(posedge clk);
    end
    finish_run(sfh_dpi_venue_frames() + 20);
    $display("locators: %0d symbols with a final record", u_sb.last_final_seq.size());
    if (u_sb.last_final_seq.size() != LOC_SYMBOLS)
      fail($sformatf("only %0d of %0d symbols have a final record", u_sb.last_final_seq.size(),
                     LOC_SYMBOLS));
  endtask

  function automatic int stash_free();
    int n = 0;
    foreach (stash_owner[e]) if (stash_owner[e] < 0) n++;
    return n;
  endfunction

  // reset alone in mid-traffic, every input port driven from the first cycle after the release
  localparam int RESET_PROBE_SYMBOL = 5;
  localparam logic [31:0] RESET_BWAIT = 321;
  localparam logic [31:0] RESET_TIMEOUT = 6000;

  bit reset_watch = 1'b0;
  longint unsigned reset_release_cycle = 0;
  int unsigned reset_violations = 0;

  always @(posedge clk)
    if (reset_watch) begin
      string what = "";
      if (s_r_tvalid && s_r_tready === 1'b1) what = "recovery beat";
      if (m_rec_tvalid !== 1'b0 && m_rec_tready) what = "record";
      if (m_gap_tvalid !== 1'b0 && m_gap_tready) what = "gap request";
      if (m_hdg_tvalid !== 1'b0) what = "hedge";
      if (psel && penable && pready === 1'b1 && rst_n === 1'b0) what = "apb access";
      if (what != "") begin
        reset_violations++;
        if (reset_violations == 1)
          fail($sformatf("%s transfer %0d cycles after the reset release, in reset or the sweep", what,
                         longint'(cycle) - longint'(reset_release_cycle)));
      end
    end

  task automatic test_reset_first_cycle();
    logic [31:0] value, probe_key = 0, probe_data = 0, probe_index = 0;
    int unsigned addr, data, ctrl = 0;
    longint unsigned done_cycle = 0;
    int n;
    venue_directed(32, 1'b1);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = 200;
    u_agent.delay_max = 400;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(100);
    repeat (1500 + $urandom_range(500)) @(posedge clk);

    // reset alone, at a recovery beat boundary so the beat held through the sweep ends a frame
    keep_phase_errors("before the reset");
    do @(negedge clk); while (s_r_tvalid && !s_r_tlast);
    assert_reset();
    reset_watch = 1'b1;
    reset_release_cycle = cycle + 8;
    repeat (5) @(posedge clk);

    // a fresh venue for the run after the sweep; its probe locator is written in the first cycle
    venue_directed(32, 1'b1);
    knob("loss_a_ppm", 10000);
    knob("loss_b_ppm", 10000);
    sfh_dpi_venue_start();
    n = sfh_dpi_venue_apb_count();
    poke_ports = 1'b1;
    r_junk = 1'b1;
    rec_ready_ppm = 1000000;
    gap_ready_ppm = 1000000;
    @(posedge clk);
    release_reset();
    reset_release_cycle = cycle;
    for (int i = 0; i < n; i++) begin
      sfh_dpi_venue_apb_get(i, addr, data);
      if (addr == SFH_REG_LOC_KEY) probe_key = data;
      if (addr == SFH_REG_LOC_DATA) probe_data = data;
      if (addr == SFH_REG_LOC_INDEX && probe_data[11:0] == RESET_PROBE_SYMBOL) begin
        probe_index = data;
        break;
      end
    end

    // first cycles out of reset: register and table accesses
    apb_write(SFH_REG_BWAIT, RESET_BWAIT);
    apb_write(SFH_REG_REQ_TIMEOUT, RESET_TIMEOUT);
    apb_read(SFH_REG_ID, value);
    if (value != SFH_ID_VALUE) fail($sformatf("ID reads %h just after the reset", value));
    loc_write(probe_key, probe_data, probe_index);
    apb_read(SFH_REG_STATUS, value);
    if (value[SFH_STATUS_SWEEP_DONE]) fail($sformatf("STATUS reads %h, sweep done at once", value));
    if (!value[SFH_STATUS_TABLE_BUSY])
      fail($sformatf("STATUS reads %h, the table write does not wait for the sweep", value));
    apb_read(SFH_REG_BWAIT, value);
    if (value != RESET_BWAIT) fail($sformatf("BWAIT reads %0d after a write in the first cycles", value));
    apb_read(SFH_REG_REQ_TIMEOUT, value);
    if (value != RESET_TIMEOUT)
      fail($sformatf("REQ_TIMEOUT reads %0d after a write in the first cycles", value));
    $display("reset: release at %0d, first accesses done at %0d", reset_release_cycle, cycle);

    // no transfer on any port until the sweep can have ended
    while (cycle < reset_release_cycle + SWEEP_CYCLES) @(posedge clk);
    reset_watch = 1'b0;
    poke_ports = 1'b0;
    do begin
      repeat (8) @(posedge clk);
      apb_read(SFH_REG_STATUS, value);
    end while (!value[SFH_STATUS_SWEEP_DONE] && cycle < reset_release_cycle + SWEEP_CYCLES + 256);
    done_cycle = cycle;
    $display("reset: sweep done seen %0d cycles after the release", done_cycle - reset_release_cycle);
    if (!value[SFH_STATUS_SWEEP_DONE]) fail("sweep not done within 4,096 cycles and a margin");

    // with ENABLE clear the held recovery beat is taken and ignored
    repeat (64) @(posedge clk);
    if (r_junk) fail("s_r_tready stays low after the sweep with ENABLE clear");
    r_junk = 1'b0;
    apb_read(SFH_REG_STATUS, value);
    if (value[SFH_STATUS_TABLE_BUSY]) fail("the table write is still pending after the sweep");
    for (int line = 0; line < 3; line++)
      for (int c = 0; c < 16; c++) begin
        read_line_counter(line, c, value);
        if (value != 0)
          fail($sformatf("line %0d counter %0d reads %0d after reset and sweep", line, c, value));
      end

    // the run after the sweep, with the probe locator left as written in the first cycle
    for (int i = 0; i < n; i++) begin
      sfh_dpi_venue_apb_get(i, addr, data);
      if (addr == SFH_REG_CTRL) ctrl = data;
      else if (addr == SFH_REG_BWAIT || addr == SFH_REG_REQ_TIMEOUT) continue;
      else if (addr == SFH_REG_LOC_KEY || addr == SFH_REG_LOC_DATA || addr == SFH_REG_LOC_INDEX ||
               addr == SFH_REG_LOC_CMD) begin
        if (addr == SFH_REG_LOC_KEY && data == probe_key) i += 3;
        else apb_write(16'(addr), data);
      end else apb_write(16'(addr), data);
    end
    apb_write(SFH_REG_CTRL, ctrl);
    u_sb.req_timeout = sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT);
    u_sb.retry_limit = sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT);
    u_agent.seq_floor = 0;
    start_traffic();
    finish_run(150);
    if (!u_sb.last_final_seq.exists(RESET_PROBE_SYMBOL))
      fail("no record for the symbol whose locator was written in the first cycle");
  endtask

  // record stream stalls during replay: long spells low and random toggling
  bit stall_on = 1'b0;
  int unsigned stall_spells = 0;
  int unsigned stall_spells_in_replay = 0;
  int unsigned spells_in_bad_frames = 0;
  int unsigned bad_frames_armed = 0;
  localparam int unsigned BAD_FRAME_TRIES = 8;
  localparam int unsigned GAP_POLL_CYCLES = 16;
  localparam int unsigned REPLAY_DELAY = 1500;
  localparam int unsigned FAST_DELAY = 300;

  // gap active as STATUS reads it
  task automatic wait_no_gap();
    logic [31:0] status;
    forever begin
      apb_read(SFH_REG_STATUS, status);
      if (!status[SFH_STATUS_GAP_ACTIVE] || !stall_on) return;
      repeat (GAP_POLL_CYCLES) @(posedge clk);
    end
  endtask

  // A bad frame that waits in the FIFO through a stall ends before any of its messages is sent, so
  // it gives no CORRECTION, and a frame that arrives while a gap is open is never sent cut-through.
  // Some spells therefore start inside a corrupted line A frame armed with no gap active, once the
  // record of one of its messages has been taken. Requests are answered sooner meanwhile, so that
  // the gaps left by the last spell close.
  task automatic stall_inside_bad_frame();
    rec_ready_ppm = 1000000;
    u_agent.delay_min = FAST_DELAY;
    u_agent.delay_max = FAST_DELAY;
    for (int tries = 0; tries < BAD_FRAME_TRIES && stall_on; tries++) begin
      int unsigned frame;
      longint unsigned first, count;
      bit sent = 1'b0;
      wait_no_gap();
      if (!stall_on) break;
      frame = a_frames_started + 1;
      corrupt_a_frame = frame;
      bad_frames_armed++;
      while (a_frames_started < frame && stall_on) @(posedge clk);
      do begin
        @(posedge clk);
        parse_header(0, first, count);
      end while (count == 0 && frame_open[0] && a_frames_started == frame);
      while (!sent && frame_open[0] && a_frames_started == frame) begin
        for (longint unsigned q = first; q < first + count; q++) if (u_sb.record_cycle.exists(q)) sent = 1'b1;
        if (!sent) @(posedge clk);
      end
      if (sent) begin
        spells_in_bad_frames++;
        break;
      end
    end
    u_agent.delay_min = REPLAY_DELAY;
    u_agent.delay_max = REPLAY_DELAY;
  endtask

  task automatic stall_driver();
    while (stall_on) begin
      int unsigned replays = u_sb.replay_records;
      if (u_sb.replay_records == 0 || $urandom_range(3) == 0) begin
        rec_ready_ppm = 700000;
        repeat (50 + $urandom_range(200)) @(posedge clk);
        continue;
      end
      if ($urandom_range(1) == 0) stall_inside_bad_frame();
      rec_ready_ppm = 0;
      stall_spells++;
      repeat (200 + $urandom_range(1800)) @(posedge clk);
      rec_ready_ppm = 500000;
      repeat (100 + $urandom_range(400)) @(posedge clk);
      if (u_sb.replay_records > replays) stall_spells_in_replay++;
    end
    rec_ready_ppm = 1000000;
  endtask

  // bad cut-through frames with a long stall between their first PROVISIONAL record and VERDICT
  localparam int unsigned LONG_STALL = 200;
  bit rec_in_frame = 1'b0;
  bit rec_frame_stalled = 1'b0;
  bit rec_after_stalled_bad = 1'b0;
  int unsigned rec_low_run = 0;
  int unsigned stalled_bad_frames = 0;
  int unsigned corrections_after_stall = 0;

  always @(posedge clk)
    if (!monitors_on) begin
      rec_in_frame = 1'b0;
      rec_frame_stalled = 1'b0;
      rec_after_stalled_bad = 1'b0;
      rec_low_run = 0;
    end else begin
      rec_low_run = m_rec_tready ? 0 : rec_low_run + 1;
      if (rec_in_frame && rec_low_run >= LONG_STALL) rec_frame_stalled = 1'b1;
      if (m_rec_tvalid && m_rec_tready)
        case (m_rec_tdata[127:124])
          SFH_RK_MSG_PROVISIONAL: rec_in_frame = 1'b1;
          SFH_RK_VERDICT: begin
            rec_after_stalled_bad = rec_in_frame && rec_frame_stalled && !m_rec_tdata[64+47];
            if (rec_after_stalled_bad) stalled_bad_frames++;
            rec_in_frame = 1'b0;
            rec_frame_stalled = 1'b0;
          end
          SFH_RK_CORRECTION: if (rec_after_stalled_bad) corrections_after_stall++;
          default: ;
        endcase
    end

  task automatic test_backpressure_replay();
    logic [31:0] value, gaps;
    int unsigned messages = 0, good_recovery = 0, openings;
    gap_setup(8, 10);
    for (int f = 70; f < 400; f += 60) plan(f, PLAN_DROP, 0);
    for (int f = 40; f < 400; f += 60) plan(f, PLAN_CORRUPT_A, CORRUPT_FCS);
    knob("max_msgs", 16);
    overflow_ok = 1'b1;
    sfh_dpi_set_strict_lost(0);
    u_agent.mode = AG_FULL;
    u_agent.delay_min = REPLAY_DELAY;
    u_agent.delay_max = REPLAY_DELAY;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{150, 30000, 2};
    bring_up();
    start_traffic();
    stall_on = 1'b1;
    fork
      stall_driver();
    join_none
    sfh_dpi_venue_set_limit(400);
    while (!sfh_dpi_venue_idle() && !finished) @(posedge clk);
    stall_on = 1'b0;
    wait fork;
    finish_run(400);

    // statistics against what the scoreboard counted
    $display("backpressure: %0d stall spells, %0d while replay ran, %0d REPLAY records", stall_spells,
             stall_spells_in_replay, u_sb.replay_records);
    if (stall_spells_in_replay < 3)
      fail($sformatf("only %0d stall spells during replay", stall_spells_in_replay));
    for (int k = SFH_RK_MSG_COMMITTED; k <= SFH_RK_MSG_REPLAY; k++) messages += u_sb.kind_count[k];
    // a suppressed decision is taken again once per symbol at each gate opening
    openings = u_sb.kind_count[SFH_RK_COMMIT] + u_sb.kind_count[SFH_RK_SYM_COMMIT] +
        u_sb.kind_count[SFH_RK_LOST];
    read_block_counter(SFH_BC_SUPPRESSED, value);
    $display("backpressure: SUPPRESSED %0d, %0d message records, %0d gate openings", value,
             messages, openings);
    if (value > messages + openings * u_sb.symbols)
      fail($sformatf("SUPPRESSED reads %0d above %0d message records and %0d re-evaluations", value,
                     messages, openings * u_sb.symbols));
    read_block_counter(SFH_BC_REPLAYED, value);
    $display("backpressure: REPLAYED %0d, %0d REPLAY and %0d COMMITTED records", value,
             u_sb.kind_count[SFH_RK_MSG_REPLAY], u_sb.kind_count[SFH_RK_MSG_COMMITTED]);
    if (value > u_sb.kind_count[SFH_RK_MSG_REPLAY] + u_sb.kind_count[SFH_RK_MSG_COMMITTED])
      fail($sformatf("REPLAYED reads %0d above the REPLAY and COMMITTED records", value));
    read_block_counter(SFH_BC_GAPS, gaps);
    $display("backpressure: GAPS %0d, %0d requests", gaps, u_sb.n_requests);
    if (gaps != u_sb.n_requests)
      fail($sformatf("GAPS reads %0d with line B idle and %0d first requests", gaps, u_sb.n_requests));
    foreach (u_sb.frames[i]) if (u_sb.frames[i].line == 2 && u_sb.frames[i].verdict == 0) good_recovery++;
    read_block_counter(SFH_BC_LATE_FILLS, value);
    if (u_sb.kind_count[SFH_RK_LOST] == 0 && value != 0)
      fail($sformatf("LATE_FILLS reads %0d with no LOST record", value));
    if (value > good_recovery)
      fail($sformatf("LATE_FILLS reads %0d above %0d good recovery frames", value, good_recovery));
    require_kind(SFH_RK_MSG_REPLAY, "REPLAY");
    require_kind(SFH_RK_CORRECTION, "CORRECTION");
    $display("backpressure: %0d bad frames armed with no gap active", bad_frames_armed);
    $display("backpressure: %0d spells started inside a bad frame, %0d bad frames stalled for %0d cycles after their first record, %0d CORRECTION records after them",
             spells_in_bad_frames, stalled_bad_frames, LONG_STALL, corrections_after_stall);
    if (stalled_bad_frames == 0 || corrections_after_stall == 0)
      fail($sformatf("no bad cut-through frame had its records stalled for %0d cycles and then corrected",
                     LONG_STALL));
  endtask

  // apb access attempted while rst_n is low, abandoned before the release as by a master in reset
  task automatic apb_attempt_in_reset(input bit write, input logic [15:0] addr,
                                      input logic [31:0] data, input int unsigned cycles);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (pready !== 1'b0)
        fail($sformatf("pready reads %b in reset, apb %s of %h", pready, write ? "write" : "read",
                       addr));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  localparam logic [31:0] IN_RESET_BWAIT = 200;
  localparam logic [31:0] IN_RESET_TS_SHIFT = 7;

  task automatic test_apb_in_reset();
    logic [31:0] value;
    venue_directed(8, 1'b0);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    bring_up();
    apb_write(SFH_REG_BWAIT, IN_RESET_BWAIT);

    assert_reset();
    apb_attempt_in_reset(1'b1, SFH_REG_BWAIT, IN_RESET_BWAIT + 1, 16);
    apb_attempt_in_reset(1'b1, SFH_REG_TS_SHIFT, IN_RESET_TS_SHIFT, 16);
    apb_attempt_in_reset(1'b0, SFH_REG_ID, 32'h0, 8);
    repeat (4) @(posedge clk);
    release_reset();
    wait_sweep();

    // the model never saw the writes, so it holds the reset values
    apb_read(SFH_REG_BWAIT, value);
    if (value != sfh_dpi_cfg_read(SFH_REG_BWAIT))
      fail($sformatf("BWAIT reads %0d after a write in reset, reset value %0d", value,
                     sfh_dpi_cfg_read(SFH_REG_BWAIT)));
    apb_read(SFH_REG_TS_SHIFT, value);
    if (value != sfh_dpi_cfg_read(SFH_REG_TS_SHIFT))
      fail($sformatf("TS_SHIFT reads %0d after a write in reset, reset value %0d", value,
                     sfh_dpi_cfg_read(SFH_REG_TS_SHIFT)));

    extra_addr.delete();
    extra_data.delete();
    configure(extra_addr, extra_data);
    u_sb.req_timeout = sfh_dpi_cfg_read(SFH_REG_REQ_TIMEOUT);
    u_sb.retry_limit = sfh_dpi_cfg_read(SFH_REG_RETRY_LIMIT);
    start_traffic();
    finish_run(30);
  endtask

  // decay after quiet spells either side of the 32-bit tick range
  localparam int TICK_SHIFT = 2;
  localparam longint unsigned TICK_FAR = (64'd1 << 32) + (64'd1 << 20);
  localparam longint unsigned TICK_NEAR = (64'd1 << 30) - (64'd1 << 21);
  localparam longint unsigned TICK_DRIFT = 64'd1 << 12;

  function automatic longint unsigned tick_of(input int symbol);
    int valid;
    longint unsigned tick = sfh_dpi_symbol_tick(symbol, valid);
    if (!valid) fail($sformatf("symbol %0d has no valid tick", symbol));
    return tick;
  endfunction

  task automatic tick_frames(input longint unsigned frames);
    knob("resume", 1);
    sfh_dpi_venue_set_limit(frames);
    wait_quiet(500);
  endtask

  task automatic test_tick_wrap();
    longint unsigned far_before, far_after, near_before, near_after;
    venue_directed(4, 1'b0);
    knob("tau_ns", 500000000);
    knob("calm_time", 1);
    knob("heartbeat_ppm", 0);
    knob("unknown_type_ppm", 0);
    knob("unknown_loc_ppm", 0);
    knob("min_msgs", 4);
    exact_line_a = 1'b1;
    expect_tail = 1'b1;
    u_sb.exact_hedges = 1'b1;
    extra_addr = '{SFH_REG_TS_SHIFT};
    extra_data = '{TICK_SHIFT};
    bring_up();
    for (int f = 20; f < 24; f++) sfh_dpi_venue_frame_symbol(f, f % 2);
    start_traffic();
    tick_frames(24);
    far_before = tick_of(0);

    // symbol 0 and then symbol 1 wake after more than 2^32 ticks
    knob("time_jump", TICK_FAR << TICK_SHIFT);
    sfh_dpi_venue_frame_symbol(24, 0);
    sfh_dpi_venue_frame_symbol(25, 1);
    tick_frames(26);
    far_after = tick_of(0);
    near_before = tick_of(1);

    // symbol 1 wakes again just under 2^30 ticks later, symbol 0 stays quiet
    knob("time_jump", TICK_NEAR << TICK_SHIFT);
    sfh_dpi_venue_frame_symbol(26, 1);
    for (int f = 27; f < 40; f++) sfh_dpi_venue_frame_symbol(f, 2 + f % 2);
    tick_frames(40);
    near_after = tick_of(1);
    finish_run(40);

    $display("tick: symbol 0 quiet for %0d ticks, symbol 1 for %0d", far_after - far_before,
             near_after - near_before);
    if (far_after - far_before < TICK_FAR || far_after - far_before > TICK_FAR + TICK_DRIFT)
      fail($sformatf("symbol 0 quiet for %0d ticks, expected %0d", far_after - far_before,
                     TICK_FAR));
    if (near_after - near_before < TICK_NEAR || near_after - near_before >= 64'd1 << 30)
      fail($sformatf("symbol 1 quiet for %0d ticks, expected %0d", near_after - near_before,
                     TICK_NEAR));
  endtask

  // corruption campaign, table loading, statistics, resets and backpressure
  `SFH_TOP_TEST(corruption_campaign)
  `SFH_TOP_TEST(undo_after_scan_pop)
  `SFH_TOP_TEST(locators_under_traffic)
  `SFH_TOP_TEST(reset_first_cycle)
  `SFH_TOP_TEST(backpressure_replay)
  `SFH_TOP_TEST(apb_in_reset)
  `SFH_TOP_TEST(tick_wrap)
