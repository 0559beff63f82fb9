  // provisional records and verdicts at the record port
  typedef struct {
    longint unsigned seq;
    int unsigned     symbol;
    longint unsigned value;
    bit              changed;
    longint unsigned cycle;
  } prov_record_t;

  typedef struct {
    longint unsigned first;
    longint unsigned count;
    bit              good;
    longint unsigned cycle;
  } verdict_t;

  bit              prov_log_on = 1'b0;
  prov_record_t    prov_log           [$];
  verdict_t        verdict_log        [$];
  longint unsigned last_value         [int unsigned];

  always @(posedge clk)
    if (prov_log_on && monitors_on && m_rec_tvalid && m_rec_tready) begin
      int unsigned symbol;
      longint unsigned value;
      symbol = m_rec_tdata[SFH_REC_SYM_LSB+:SFH_SYM_W];
      value  = m_rec_tdata[SFH_REC_FV_LSB+:SFH_FV_W];
      case (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W])
        SFH_RK_MSG_PROVISIONAL: begin
          prov_record_t p;
          p.seq = m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
          p.symbol = symbol;
          p.value = value;
          p.changed = !last_value.exists(symbol) || last_value[symbol] != value;
          p.cycle = cycle;
          prov_log.push_back(p);
        end
        SFH_RK_VERDICT: begin
          verdict_t v;
          v.first = m_rec_tdata[SFH_REC_SEQ_LSB+:SFH_SEQ_W];
          v.count = m_rec_tdata[SFH_REC_FV_LSB+:16];
          v.good  = m_rec_tdata[SFH_REC_FV_LSB+47];
          v.cycle = cycle;
          verdict_log.push_back(v);
        end
        default: ;
      endcase
      if (m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] <= SFH_RK_MSG_REPLAY ||
          m_rec_tdata[SFH_REC_KIND_LSB+:SFH_RK_W] == SFH_RK_CORRECTION)
        last_value[symbol] = value;
    end

  // Long cut-through frames on line A with a zero band, so that nearly every message would hedge,
  // and a bad FCS on some of them. A held decision is taken with the VERDICT, which reaches the
  // record port at most OUT_SKEW cycles later, so no hedge carrying the new value of a provisional
  // record may leave before that, whether the frame is good or bad.
  task automatic test_hedge_waits_verdict();
    int unsigned early_frames = 0, good_hedged = 0, bad_frames = 0;
    venue_directed(16, 1'b1);
    knob("lag_b", 150);
    knob("band", 0);
    knob("min_msgs", 16);
    knob("max_msgs", 30);
    knob("max_payload", 1400);
    knob("idle_ppm", 0);
    for (int f = 12; f < 120; f += 15) plan(f, PLAN_CORRUPT_A, CORRUPT_FCS);
    expect_tail = 1'b1;
    prov_log_on = 1'b1;
    bring_up();
    start_traffic();
    finish_run(130);

    foreach (verdict_log[i]) begin
      verdict_t v = verdict_log[i];
      longint unsigned first_record = 0;
      bit hedged = 1'b0;
      foreach (prov_log[j]) begin
        prov_record_t p = prov_log[j];
        if (p.seq < v.first || p.seq >= v.first + v.count || p.cycle > v.cycle) continue;
        if (first_record == 0 || p.cycle < first_record) first_record = p.cycle;

        // a record that leaves the value as it was cannot be told from the record before it
        if (!p.changed) continue;
        foreach (u_sb.hedges[k]) begin
          if (u_sb.hedges[k].symbol != p.symbol || u_sb.hedges[k].value != p.value) continue;
          if (u_sb.hedges[k].cycle + u_sb.OUT_SKEW < p.cycle) continue;
          if (u_sb.hedges[k].cycle + u_sb.OUT_SKEW < v.cycle)
            fail($sformatf(
                 "hedge sym %0d value %h at cycle %0d, seq %0d is held for the %s VERDICT %0d+%0d at %0d",
                 p.symbol,
                 p.value,
                 u_sb.hedges[k].cycle,
                 p.seq,
                 v.good ? "good" : "bad",
                 v.first,
                 v.count,
                 v.cycle
                 ));
          else if (v.good) hedged = 1'b1;
        end
      end
      if (first_record != 0 && first_record + 2 * u_sb.OUT_SKEW < v.cycle) early_frames++;
      if (v.good && hedged) good_hedged++;
      if (!v.good && first_record != 0) bad_frames++;
    end

    // the check must have had something to catch
    $display(
        "hedge_waits_verdict: %0d VERDICT records, %0d with a record more than %0d cycles ahead, %0d good ones hedged, %0d bad ones with records",
        verdict_log.size(), early_frames, 2 * u_sb.OUT_SKEW, good_hedged, bad_frames);
    if (early_frames < 20)
      fail($sformatf(
           "only %0d frames with a record more than %0d cycles before the VERDICT",
           early_frames,
           2 * u_sb.OUT_SKEW
           ));
    if (good_hedged < 10) fail($sformatf("only %0d good cut-through frames hedged", good_hedged));
    if (bad_frames < 4) fail($sformatf("only %0d bad cut-through frames sent records", bad_frames));
    require_kind(SFH_RK_CORRECTION, "CORRECTION");
  endtask

  `SFH_TOP_TEST(hedge_waits_verdict)
