  // hedge gate: pending decisions, values after restores, flips and scans, start-up state

  typedef struct {
    int unsigned     kind;
    int unsigned     symbol;
    longint unsigned seq;
    longint unsigned value;
    longint unsigned cycle;
  } gate_record_t;

  bit           gate_log_on = 1'b0;
  gate_record_t gate_log      [$];

  always @(posedge clk)
    if (gate_log_on && monitors_on && m_rec_tvalid && m_rec_tready) begin
      gate_record_t r;
      r.kind = m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W];
      r.symbol = m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W];
      r.seq = m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
      r.value = m_rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W];
      r.cycle = cycle;
      gate_log.push_back(r);
    end

  // +gate_dump=SYM lists the records and hedges of one symbol at the end of a test
  function automatic void gate_dump();
    int unsigned y;
    if (!$value$plusargs("gate_dump=%d", y)) return;
    foreach (gate_log[i])
      if (gate_log[i].symbol == y || gate_log[i].kind inside {SFH_RK_COMMIT, SFH_RK_LOST, SFH_RK_SESSION})
        $display("[%0d] record kind %0d sym %0d seq %0d value %h", gate_log[i].cycle, gate_log[i].kind,
                 gate_log[i].symbol, gate_log[i].seq, gate_log[i].value);
    foreach (u_sb.hedges[i])
      if (u_sb.hedges[i].symbol == y)
        $display("[%0d] hedge sym %0d value %h", u_sb.hedges[i].cycle, y, u_sb.hedges[i].value);
  endfunction

  // cycle of the first record of a kind at or after a cycle, zero when there is none
  function automatic longint unsigned first_record_cycle(input int unsigned kind,
                                                         input longint unsigned from);
    foreach (gate_log[i]) if (gate_log[i].kind == kind && gate_log[i].cycle >= from) return gate_log[i].cycle;
    return 0;
  endfunction

  // a hedge can leave this many cycles before the record that caused it
  localparam int unsigned HEDGE_LEAD = 24;

  function automatic bit final_value(input int unsigned symbol, input longint unsigned seq,
                                     output longint unsigned value);
    int unsigned owner;
    return u_sb.final_record(seq, owner, value) && owner == symbol;
  endfunction

  // A zero band makes every new committed value of a clean symbol hedge, so at the end of a run
  // the last hedge of a symbol carries its committed value.
  task automatic check_band_zero_end(input string name);
    for (int unsigned y = 0; y < u_sb.symbols; y++) begin
      sfh_state_t st;
      int stale;
      longint unsigned last = 0;
      bit hedged = 1'b0;
      sfh_dpi_symbol(y, st, stale);
      if (stale || !st[SFH_SST_FV_VALID_BIT]) continue;
      foreach (u_sb.hedges[i])
        if (u_sb.hedges[i].symbol == y) begin
          last = u_sb.hedges[i].value;
          hedged = 1'b1;
        end
      if (hedged && last != st[SFH_SST_FV_LSB+:SFH_FV_W])
        fail($sformatf("%s: sym %0d ends with committed value %h, its last hedge carried %h, band 0",
                       name, y, st[SFH_SST_FV_LSB+:SFH_FV_W], last));
    end
  endtask

  // Case A: a gap is lost while post-gap frames have produced SPECULATIVE records, then a snapshot
  // after the end of the feed restores every symbol. A hedge after the LOST record can carry only a value that its symbol
  // holds after its RESTORE record.
  task automatic test_hedge_restore_voided();
    logic [31:0] lo, hi;
    longint unsigned as_of, lost_cycle;
    longint unsigned restore_at[int unsigned];
    longint unsigned restore_n[int unsigned];
    longint unsigned restore_fv[int unsigned];
    int unsigned voided[int unsigned];
    venue_directed(8, 1'b0);
    knob("first_seq", 100);
    knob("min_msgs", 1);
    knob("max_msgs", 4);
    knob("idle_ppm", 1000000);
    knob("idle_max", 10);
    knob("heartbeat_ppm", 0);
    knob("band", 0);
    plan(21, PLAN_DROP, 0);
    u_agent.mode = AG_NEVER;
    extra_addr = '{SFH_REG_BWAIT, SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{20, 400, 0};
    gate_log_on = 1'b1;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(200);
    wait_for("LOST record", COUNT_LOST, 1, 30000);
    repeat (300) @(posedge clk);

    // the snapshot arrives in frames of three records while the feed goes on, as a host sends it
    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    as_of = {hi, lo} - 1;
    snapshot(0, 8, as_of, 3);
    finish_run(200);
    gate_dump();

    lost_cycle = first_record_cycle(SFH_RK_LOST, 0);
    foreach (gate_log[i]) begin
      gate_record_t r = gate_log[i];
      longint unsigned v;
      if (r.kind == SFH_RK_MSG_SPECULATIVE && r.cycle < lost_cycle && !final_value(r.symbol, r.seq, v))
        voided[r.symbol]++;
      if (r.kind == SFH_RK_RESTORE && !restore_at.exists(r.symbol)) begin
        restore_at[r.symbol] = r.cycle;
        restore_n[r.symbol] = r.seq;
        restore_fv[r.symbol] = r.value;
      end
    end
    $display("hedge_restore_voided: LOST record at %0d, snapshot as of %0d, %0d symbols with voided SPECULATIVE records, %0d restored",
             lost_cycle, as_of, voided.size(), restore_at.size());
    if (lost_cycle == 0 || restore_at.size() != 8) begin
      fail($sformatf("the run needs a LOST record and 8 RESTORE records, saw %0d RESTORE records",
                     restore_at.size()));
      return;
    end
    if (voided.size() == 0) fail("no symbol had a SPECULATIVE record voided by the LOST record");

    foreach (u_sb.hedges[i]) begin
      int unsigned y = u_sb.hedges[i].symbol;
      longint unsigned value = u_sb.hedges[i].value;
      bit held = 1'b0;
      if (u_sb.hedges[i].cycle < lost_cycle) continue;
      if (restore_at.exists(y)) begin
        if (value == restore_fv[y]) held = 1'b1;
        foreach (u_sb.entries[s]) begin
          longint unsigned v;
          if (s > restore_n[y] && final_value(y, s, v) && v == value) held = 1'b1;
        end
      end
      if (!held)
        fail($sformatf("hedge sym %0d value %h at cycle %0d after the LOST record, not a value it holds after its RESTORE record at %0d",
                       y, value, u_sb.hedges[i].cycle, restore_at.exists(y) ? restore_at[y] : 0));
    end
  endtask

  // Case B: two gaps a few frames apart answered by one recovery frame that also carries the
  // messages between them. A symbol with a message in the second gap and SPECULATIVE records after
  // it has its fill applied and its later messages committed again, and may hedge only after that.
  task automatic test_hedge_fill_at_commit();
    longint unsigned gap2_first, gap2_end, commit_cycle, first_request;
    int unsigned reached = 0;
    venue_directed(4, 1'b0);
    knob("heartbeat_ppm", 0);
    knob("band", 0);
    plan(30, PLAN_DROP, 0);
    plan(33, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_BWAIT};
    extra_data = '{20};
    expect_tail = 1'b1;
    u_agent.mode = AG_SCRIPT;
    u_agent.delay_min = 400;
    u_agent.frame_msgs = 100000;
    u_agent.script_sizes.push_back(2);
    u_agent.script_styles.push_back(AS_NEVER);
    u_agent.script_styles.push_back(AS_SPAN);
    gate_log_on = 1'b1;
    bring_up();
    start_traffic();
    finish_run(120);
    gate_dump();

    find_line_a_holes();
    if (hole_first.size() != 2 || u_sb.request_log.size() == 0) begin
      fail($sformatf("the run needs two gaps on line A, found %0d", hole_first.size()));
      return;
    end
    gap2_first = hole_first[1];
    gap2_end = hole_end[1];
    first_request = u_sb.request_log[0].cycle;
    commit_cycle = first_record_cycle(SFH_RK_COMMIT, 0);
    if (commit_cycle == 0) begin
      fail("no COMMIT record");
      return;
    end

    for (int unsigned x = 0; x < u_sb.symbols; x++) begin
      longint unsigned fill_seq = 0, last_spec = 0, settled = 0, v;
      bit replaced = 1'b0;
      for (longint unsigned s = gap2_first; s < gap2_end; s++)
        if (u_sb.entries.exists(s) && u_sb.entries[s].symbol == x) fill_seq = s;
      if (fill_seq == 0) continue;
      foreach (gate_log[i])
        if (gate_log[i].symbol == x && gate_log[i].kind == SFH_RK_MSG_SPECULATIVE &&
            gate_log[i].seq > fill_seq && gate_log[i].cycle < commit_cycle) begin
          if (gate_log[i].seq > last_spec) last_spec = gate_log[i].seq;
          if (final_value(x, gate_log[i].seq, v) && v != gate_log[i].value) replaced = 1'b1;
        end
      if (last_spec == 0) continue;
      reached += replaced;

      // the last of the records that commit the fill and the SPECULATIVE messages after it
      foreach (gate_log[i])
        if (gate_log[i].symbol == x && gate_log[i].kind <= SFH_RK_MSG_REPLAY &&
            gate_log[i].seq >= fill_seq && gate_log[i].seq <= last_spec &&
            final_value(x, gate_log[i].seq, v) && v == gate_log[i].value && gate_log[i].cycle > settled)
          settled = gate_log[i].cycle;
      foreach (gate_log[i])
        if (gate_log[i].symbol == x && gate_log[i].kind == SFH_RK_SYM_COMMIT &&
            gate_log[i].cycle > commit_cycle && gate_log[i].seq >= last_spec) begin
          if (gate_log[i].cycle > settled) settled = gate_log[i].cycle;
          break;
        end
      $display("hedge_fill_at_commit: sym %0d fill at %0d, SPECULATIVE up to %0d%s, committed by cycle %0d",
               x, fill_seq, last_spec, replaced ? " (replaced)" : "", settled);
      foreach (u_sb.hedges[i])
        if (u_sb.hedges[i].symbol == x && u_sb.hedges[i].cycle > first_request) begin
          bit settled_value = 1'b0;
          foreach (u_sb.entries[s])
            if (s >= last_spec && final_value(x, s, v) && v == u_sb.hedges[i].value) settled_value = 1'b1;
          if (u_sb.hedges[i].cycle + HEDGE_LEAD < settled || !settled_value)
            fail($sformatf("hedge sym %0d value %h at cycle %0d, expected no hedge before cycle %0d and then only values of seq %0d on",
                           x, u_sb.hedges[i].value, u_sb.hedges[i].cycle, settled - HEDGE_LEAD, last_spec));
        end
    end
    $display("hedge_fill_at_commit: gaps at %0d and %0d, COMMIT record at %0d, %0d symbols with replaced SPECULATIVE values",
             hole_first[0], gap2_first, commit_cycle, reached);
    if (reached == 0)
      fail("no symbol had a message in the second gap and a SPECULATIVE value replaced after the fill");
  endtask

  // The feed ends 25 frames after the second gap and the first gap is answered after that, so the
  // scan's COMMITTED records of a speculative symbol leave after its newer SPECULATIVE records, and
  // the fill of the second gap flips it.
  localparam int unsigned GAP1_ANSWER = 4500;
  localparam int unsigned GAP2_ANSWER = 6000;

  task automatic test_hedge_flip_after_scan();
    longint unsigned gap1_first, gap1_count, gap1_cycle, gap2_first, gap2_count, gap2_cycle;
    longint unsigned flip_cycle = 0, flip_seq = 0;
    int unsigned reached = 0;
    venue_directed(8, 1'b0);
    knob("first_seq", 1000);
    knob("min_msgs", 1);
    knob("max_msgs", 3);
    knob("heartbeat_ppm", 0);
    knob("band", 0);
    plan(10, PLAN_DROP, 0);
    plan(40, PLAN_DROP, 0);
    extra_addr = '{SFH_REG_REQ_TIMEOUT, SFH_REG_RETRY_LIMIT};
    extra_data = '{20000, 2};
    expect_tail = 1'b1;
    u_agent.mode = AG_NEVER;
    gate_log_on = 1'b1;
    bring_up();
    start_traffic();
    sfh_dpi_venue_set_limit(65);

    wait_for("first gap request", COUNT_REQUESTS, 1, 20000);
    gap1_first = u_sb.request_log[0].first;
    gap1_count = u_sb.request_log[0].count;
    gap1_cycle = u_sb.request_log[0].cycle;
    wait_for("second gap request", COUNT_REQUESTS, 2, 20000);
    gap2_first = u_sb.request_log[1].first;
    gap2_count = u_sb.request_log[1].count;
    gap2_cycle = u_sb.request_log[1].cycle;
    while (cycle < gap1_cycle + GAP1_ANSWER) @(posedge clk);
    if (sfh_dpi_venue_build_retx(gap1_first, gap1_count, 16) < 0) fail("venue cannot answer the first gap");
    while (cycle < gap2_cycle + GAP2_ANSWER) @(posedge clk);
    if (sfh_dpi_venue_build_retx(gap2_first, gap2_count, 16) < 0) fail("venue cannot answer the second gap");
    wait_quiet(2000);
    end_checks();
    gate_dump();

    foreach (gate_log[i])
      if (gate_log[i].kind == SFH_RK_COMMIT && flip_cycle == 0) begin
        flip_cycle = gate_log[i].cycle;
        flip_seq = gate_log[i].seq;
      end
    if (flip_cycle == 0 || gap2_first < gap1_first + gap1_count) begin
      fail("the run needs two gaps and a COMMIT record");
      return;
    end

    // symbols in neither gap whose scan records of the first fill follow their last SPECULATIVE record
    for (int unsigned x = 0; x < u_sb.symbols; x++) begin
      longint unsigned newest_spec = 0, spec_cycle = 0, scan_after = 0, flip_value = 0, flip_at = 0, v;
      bit in_gap = 1'b0;
      for (longint unsigned s = gap1_first; s < gap1_first + gap1_count; s++)
        if (u_sb.entries.exists(s) && u_sb.entries[s].symbol == x) in_gap = 1'b1;
      for (longint unsigned s = gap2_first; s < gap2_first + gap2_count; s++)
        if (u_sb.entries.exists(s) && u_sb.entries[s].symbol == x) in_gap = 1'b1;
      if (in_gap) continue;
      foreach (gate_log[i])
        if (gate_log[i].symbol == x && gate_log[i].cycle < flip_cycle &&
            gate_log[i].kind == SFH_RK_MSG_SPECULATIVE && gate_log[i].seq > gap2_first) begin
          if (gate_log[i].seq > newest_spec) newest_spec = gate_log[i].seq;
          spec_cycle = gate_log[i].cycle;
        end
      foreach (gate_log[i])
        if (gate_log[i].symbol == x && gate_log[i].cycle < flip_cycle && gate_log[i].cycle > spec_cycle &&
            gate_log[i].kind == SFH_RK_MSG_COMMITTED && gate_log[i].seq < gap2_first)
          scan_after = gate_log[i].seq;
      if (newest_spec == 0 || scan_after == 0) continue;
      reached++;
      foreach (u_sb.entries[s])
        if (s < flip_seq && s > flip_at && final_value(x, s, v)) begin
          flip_at = s;
          flip_value = v;
        end
      $display("hedge_flip_after_scan: sym %0d SPECULATIVE up to %0d, scan record of %0d after it, committed value at the flip %h (seq %0d)",
               x, newest_spec, scan_after, flip_value, flip_at);
      foreach (u_sb.hedges[i])
        if (u_sb.hedges[i].symbol == x && u_sb.hedges[i].cycle + HEDGE_LEAD >= flip_cycle) begin
          bit newer = 1'b0;
          foreach (u_sb.entries[s])
            if (s >= flip_at && final_value(x, s, v) && v == u_sb.hedges[i].value) newer = 1'b1;
          if (!newer)
            fail($sformatf("hedge sym %0d value %h at cycle %0d after the flip, committed value at the flip %h (seq %0d)",
                           x, u_sb.hedges[i].value, u_sb.hedges[i].cycle, flip_value, flip_at));
        end
    end
    $display("hedge_flip_after_scan: gaps %0d+%0d and %0d+%0d, COMMIT record at %0d, %0d symbols reached the case",
             gap1_first, gap1_count, gap2_first, gap2_count, flip_cycle, reached);
    if (reached == 0)
      fail("no symbol outside both gaps had scan records after its last SPECULATIVE record");
    check_band_zero_end("hedge_flip_after_scan");
  endtask

  // CTRL.INIT_STALE written after the sweep, with ENABLE, so every symbol is stale from the first
  // frame. Nothing but VERDICT records until a snapshot restores three symbols, which then resume.
  localparam int unsigned STALE_RESTORED = 3;

  task automatic test_init_stale_after_sweep();
    logic [31:0] value, lo, hi;
    longint unsigned as_of;
    longint unsigned restore_at[int unsigned];
    int unsigned resumed[int unsigned];
    int unsigned ctrl;
    venue_directed(8, 1'b0);
    knob("first_seq", 1000);
    knob("min_msgs", 4);
    knob("max_msgs", 4);
    knob("idle_ppm", 1000000);
    knob("idle_max", 30);
    knob("heartbeat_ppm", 0);
    knob("band", 0);
    expect_tail = 1'b1;
    gate_log_on = 1'b1;
    bring_up();
    ctrl = sfh_dpi_cfg_read(SFH_REG_CTRL) | (1 << SFH_CTRL_INIT_STALE);
    apb_write(SFH_REG_CTRL, ctrl);
    apb_read(SFH_REG_CTRL, value);
    if (value != ctrl) fail($sformatf("CTRL reads %h after a write of %h", value, ctrl));
    start_traffic();
    u_sb.all_stale_since = cycle;
    sfh_dpi_venue_set_limit(80);
    while (sfh_dpi_venue_frames() < 40) @(posedge clk);
    repeat (200) @(posedge clk);

    apb_read(SFH_REG_EXPECTED_LO, lo);
    apb_read(SFH_REG_EXPECTED_HI, hi);
    as_of = {hi, lo} - 1;
    if (sfh_dpi_venue_build_snapshot(0, STALE_RESTORED, as_of, 8) < 0)
      fail("venue cannot build the snapshot");
    wait_quiet(2000);
    end_checks();
    gate_dump();

    foreach (gate_log[i]) begin
      gate_record_t r = gate_log[i];
      if (r.kind == SFH_RK_RESTORE) begin
        if (!restore_at.exists(r.symbol)) restore_at[r.symbol] = r.cycle;
        continue;
      end
      if (r.kind == SFH_RK_VERDICT) continue;
      if (r.kind <= SFH_RK_MSG_REPLAY && restore_at.exists(r.symbol) && r.seq > as_of) begin
        resumed[r.symbol]++;
        continue;
      end
      if (r.kind == SFH_RK_SYM_COMMIT && restore_at.exists(r.symbol)) continue;
      fail($sformatf("record kind %0d sym %0d seq %0d at cycle %0d while the symbol is stale",
                     r.kind, r.symbol, r.seq, r.cycle));
      break;
    end
    foreach (u_sb.hedges[i])
      if (!restore_at.exists(u_sb.hedges[i].symbol) ||
          u_sb.hedges[i].cycle + HEDGE_LEAD < restore_at[u_sb.hedges[i].symbol])
        fail($sformatf("hedge sym %0d value %h at cycle %0d while the symbol is stale",
                       u_sb.hedges[i].symbol, u_sb.hedges[i].value, u_sb.hedges[i].cycle));
    $display("init_stale_after_sweep: snapshot as of %0d, %0d symbols restored, %0d of them resumed, %0d VERDICT records",
             as_of, restore_at.size(), resumed.size(), u_sb.kind_count[SFH_RK_VERDICT]);
    if (u_sb.kind_count[SFH_RK_VERDICT] == 0) fail("no VERDICT record, so no cut-through frame was seen");
    if (restore_at.size() != STALE_RESTORED)
      fail($sformatf("%0d RESTORE records for a snapshot of %0d symbols", restore_at.size(), STALE_RESTORED));
    else if (resumed.size() != STALE_RESTORED)
      fail($sformatf("only %0d of %0d restored symbols have records after the snapshot", resumed.size(), STALE_RESTORED));
  endtask

  `SFH_TOP_TEST(hedge_restore_voided)
  `SFH_TOP_TEST(hedge_fill_at_commit)
  `SFH_TOP_TEST(hedge_flip_after_scan)
  `SFH_TOP_TEST(init_stale_after_sweep)
