module tb_sfh_spc;
  import sfh_spc_arb_pkg::*;

  `include "sfh_params.vh"

  localparam int SWEEP_CYCLES = SFH_NUM_SYMBOLS;
  localparam int QUIET_CYCLES = 400;
  localparam int QUIET_LIMIT = 200000;
  localparam int SLOT_WINDOW = 8;
  localparam int HOLD_LIMIT = 4000;
  localparam longint unsigned NOT_FINAL = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam int EXP_WAIT = 64;
  localparam int STALL_LIMIT = 50000;
  localparam real MIN_REPLAY_RATE = 0.6;
  localparam real MIN_LIVE_RATE = 0.2;
  localparam int FINISH_SLACK = 40;
  localparam int CAUGHT_LIMIT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic in_valid;
  wire in_ready;
  logic [SFH_ITEM_W-1:0] in_data;

  wire fvi_valid;
  wire [2:0] fvi_op;
  wire [SFH_SYM_W-1:0] fvi_sym;
  wire fvi_rd_bank;
  wire fvi_wr_bank;
  wire [SFH_SEQ_W-1:0] fvi_seq;
  wire [SFH_ACTION_W-1:0] fvi_action;
  wire [SFH_PRICE_W-1:0] fvi_price;
  wire [SFH_QTY_W-1:0] fvi_size;
  wire [SFH_TICK_W-1:0] fvi_tick;
  wire fvi_tick_low;
  wire [SFH_PRICE_W-1:0] fvi_ask_price;
  wire [SFH_QTY_W-1:0] fvi_ask_size;
  wire [SFH_RK_W-1:0] fvi_kind;
  wire [1:0] fvi_hedge;

  logic out_accept;
  wire fv_host_slot_req;
  logic out_host_slot_req;
  logic cfg_init_stale;
  logic sweep_active;
  logic [SFH_SYM_W-1:0] sweep_addr;
  logic sweep_done;
  wire [SFH_SEQ_W-1:0] spc_commit;
  wire spc_walks_pending;
  wire [SFH_SEQ_W-1:0] spc_walk_low;
  wire [SFH_TAKEN_W-1:0] spc_taken;
  logic [SFH_SYM_W-1:0] clean_query_sym;
  wire clean_query_clean;
  wire [SFH_BLOCK_CNT-1:0] spc_block_evt;

  wire rec_valid;
  wire [SFH_RK_W-1:0] rec_kind;
  wire [SFH_SYM_W-1:0] rec_sym;
  wire [SFH_SEQ_W-1:0] rec_seq;
  wire [SFH_FV_W-1:0] rec_value;
  wire [1:0] rec_hedge;

  logic exp_wr_valid;
  logic [1:0] exp_wr_table;
  logic [SFH_EXP_ADDR_W-1:0] exp_wr_addr;
  logic [SFH_ALPHA_W-1:0] exp_wr_data;
  wire exp_wr_done;

  sfh_spc u_spc (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (in_data),
      .fvi_valid        (fvi_valid),
      .fvi_op           (fvi_op),
      .fvi_sym          (fvi_sym),
      .fvi_rd_bank      (fvi_rd_bank),
      .fvi_wr_bank      (fvi_wr_bank),
      .fvi_seq          (fvi_seq),
      .fvi_action       (fvi_action),
      .fvi_price        (fvi_price),
      .fvi_size         (fvi_size),
      .fvi_tick         (fvi_tick),
      .fvi_tick_low     (fvi_tick_low),
      .fvi_ask_price    (fvi_ask_price),
      .fvi_ask_size     (fvi_ask_size),
      .fvi_kind         (fvi_kind),
      .fvi_hedge        (fvi_hedge),
      .out_accept       (out_accept),
      .fv_host_slot_req (fv_host_slot_req),
      .out_host_slot_req(out_host_slot_req),
      .cfg_init_stale   (cfg_init_stale),
      .sweep_active     (sweep_active),
      .sweep_addr       (sweep_addr),
      .sweep_done       (sweep_done),
      .spc_commit       (spc_commit),
      .spc_walks_pending(spc_walks_pending),
      .spc_walk_low     (spc_walk_low),
      .spc_taken        (spc_taken),
      .clean_query_sym  (clean_query_sym),
      .clean_query_clean(clean_query_clean),
      .block_evt        (spc_block_evt)
  );

  sfh_fv u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .fvi_valid    (fvi_valid),
      .fvi_op       (fvi_op),
      .fvi_sym      (fvi_sym),
      .fvi_rd_bank  (fvi_rd_bank),
      .fvi_wr_bank  (fvi_wr_bank),
      .fvi_seq      (fvi_seq),
      .fvi_action   (fvi_action),
      .fvi_price    (fvi_price),
      .fvi_size     (fvi_size),
      .fvi_tick     (fvi_tick),
      .fvi_tick_low (fvi_tick_low),
      .fvi_ask_price(fvi_ask_price),
      .fvi_ask_size (fvi_ask_size),
      .fvi_kind     (fvi_kind),
      .fvi_hedge    (fvi_hedge),
      .rec_valid    (rec_valid),
      .rec_kind     (rec_kind),
      .rec_sym      (rec_sym),
      .rec_seq      (rec_seq),
      .rec_value    (rec_value),
      .rec_hedge    (rec_hedge),
      .exp_wr_valid (exp_wr_valid),
      .exp_wr_table (exp_wr_table),
      .exp_wr_addr  (exp_wr_addr),
      .exp_wr_data  (exp_wr_data),
      .exp_wr_done  (exp_wr_done),
      .host_slot_req(fv_host_slot_req),
      .sweep_active (sweep_active),
      .sweep_addr   (sweep_addr)
  );

  always #1.28 clk = ~clk;

  // test knobs
  string test_name;
  string scenario;
  int unsigned seed;
  int unsigned idle_pct;
  int unsigned idle_max;
  int unsigned accept_low_pct;
  int unsigned host_req_per_mille;
  bit measure_rate;
  bit need_bad_verdict;
  bit need_correction;
  bit need_commit;
  bit need_walk;
  bit need_lost;
  bit need_session;
  bit need_live_in_walk;
  bit need_bad_in_walk;
  bit need_gap_in_walk;
  bit check_finish;
  bit random_knobs;
  bit need_held_linked;
  bit need_closing_linked;
  bit need_noop_cut;

  longint unsigned cycle = 0;
  longint unsigned max_cycles;
  bit failed;
  string fail_reason;
  bit running;

  int unsigned show_limit;
  bit trace;
  int unsigned n_fail;

  function automatic void fail(string reason);
    if (n_fail++ < show_limit) $display("cycle %0d: %s", cycle, reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = $sformatf("cycle %0d: %s", cycle, reason);
    end
  endfunction

  function automatic bit go();
    return !failed || n_fail < show_limit;
  endfunction

  function automatic int unsigned urand(int unsigned n);
    return n == 0 ? 0 : $urandom % n;
  endfunction

  // expected records from the markers sent
  typedef enum int {
    EV_VERDICT,
    EV_COMMIT,
    EV_LOST,
    EV_SESSION
  } ev_kind_t;

  typedef struct {
    ev_kind_t kind;
    bit optional;
    logic [63:0] seq;
    logic [47:0] value;
    bit good;
  } ev_t;

  ev_t events[$];

  // item mirror of the sequence state
  logic [63:0] mirror_expected;
  bit [1:0] mirror_state[SFH_NUM_GAPS];
  logic [63:0] frame_first;
  bit frame_open;
  int unsigned items_accepted;
  int unsigned bad_verdicts;
  int cur_tag;
  int unsigned n_items;
  int unsigned live_in_walk;
  int unsigned bad_in_walk;
  int unsigned gap_in_walk;
  bit noop_frame_open;
  int unsigned noop_plain;
  int unsigned noop_in_scan;
  int unsigned noop_scan_end;

  function automatic int open_gap_count();
    int n = 0;
    for (int g = 0; g < SFH_NUM_GAPS; g++) n += mirror_state[g] == SFH_GAP_REAL;
    return n;
  endfunction

  // replay rate measurement
  int rate_state;
  longint unsigned rate_t0;
  longint unsigned rate_t1;
  int unsigned rate_replays;
  int unsigned rate_live;

  function automatic void take_item(logic [SFH_ITEM_W-1:0] d, int tag);
    logic [SFH_MARKER_W-1:0] mk;
    int gaps_before;
    items_accepted++;
    if (trace)
      $display(
          "%0d item %0d %s %h",
          cycle,
          items_accepted - 1,
          d[SFH_ITEM_KIND_BIT] ? "marker" : "message",
          d[SFH_ITEM_KIND_BIT] ? d[SFH_ITEM_MARKER_LSB+:SFH_MARKER_W] : {
               d[SFH_ITEM_SEQ_LSB+:64], 4'(d[SFH_ITEM_CLASS_LSB+:3]), 4'(d[SFH_ITEM_GAP_LSB+:2]), 16'(d[SFH_ITEM_SYM_LSB+:12])}
      );
    if (d[SFH_ITEM_KIND_BIT] == 1'b0) begin
      logic [2:0] cls;
      cls = d[SFH_ITEM_CLASS_LSB+:3];
      if (!frame_open) frame_first = d[SFH_ITEM_SEQ_LSB+:64];
      frame_open = 1'b1;
      if (tag == 3) begin
        noop_frame_open = 1'b1;
        if (u_spc.scanning_q === 1'b1 && open_gap_count() == 0) noop_in_scan++;
        else if (u_spc.scanning_q === 1'b0 && spc_walks_pending === 1'b0) noop_plain++;
      end
      if ((cls == SFH_CLASS_PROV || cls == SFH_CLASS_LIVE) && spc_walks_pending === 1'b1)
        live_in_walk++;
      if ((rate_state == 1 || rate_state == 2) && cls == SFH_CLASS_LIVE) rate_live++;
      return;
    end
    mk = d[SFH_ITEM_MARKER_LSB+:SFH_MARKER_W];
    case (mk[3:0])
      SFH_MK_FRAME_END: begin
        mirror_expected = mk[SFH_MK_SEQ_LSB+:64];
        if (mk[SFH_MK_CUT_BIT]) begin
          ev_t e;
          e.kind = EV_VERDICT;
          e.optional = 1'b0;
          e.seq = frame_first;
          e.value = '0;
          e.value[15:0] = mk[SFH_MK_COUNT_LSB+:16];
          e.good = mk[SFH_MK_GOOD_BIT];
          events.push_back(e);
          if (!mk[SFH_MK_GOOD_BIT] && spc_walks_pending === 1'b1) bad_in_walk++;
        end
        frame_open = 1'b0;
        noop_frame_open = 1'b0;
      end
      SFH_MK_GAP_SET: begin
        int id;
        bit [1:0] st;
        id = int'(mk[SFH_MK_GAP_ID_LSB+:2]);
        st = mk[SFH_MK_GAP_STATE_LSB+:2];
        gaps_before = open_gap_count();
        if (st == SFH_GAP_REAL && spc_walks_pending === 1'b1 && mirror_state[id] != SFH_GAP_REAL)
          gap_in_walk++;
        if (st == SFH_GAP_LOST) begin
          ev_t e;
          e.kind = EV_LOST;
          e.optional = 1'b0;
          e.seq = mk[SFH_MK_SEQ_LSB+:64];
          e.value = mk[SFH_MK_COUNT_LSB+:SFH_MK_SPAN_W];
          e.good = 1'b0;
          events.push_back(e);
          mirror_state[id] = SFH_GAP_FREE;
        end else begin
          mirror_state[id] = st;
        end
        if (gaps_before > 0 && open_gap_count() == 0) begin
          ev_t e;
          e.kind = EV_COMMIT;
          e.optional = st == SFH_GAP_LOST;
          e.seq = mirror_expected;
          e.value = '0;
          e.good = 1'b0;
          events.push_back(e);
        end
        if (tag == 1 && rate_state == 0) begin
          rate_state = 1;
          rate_t0 = cycle;
        end
      end
      SFH_MK_SESSION: begin
        ev_t e;
        e.kind = EV_SESSION;
        e.optional = 1'b0;
        e.seq = mk[SFH_MK_SEQ_LSB+:64];
        e.value = mk[SFH_MK_COUNT_LSB+:48];
        e.good = 1'b0;
        events.push_back(e);
        for (int g = 0; g < SFH_NUM_GAPS; g++) mirror_state[g] = SFH_GAP_FREE;
        mirror_expected = 64'(mk[SFH_MK_COUNT_LSB+:48]);
      end
      default: fail($sformatf("testbench sent marker kind %0d", mk[3:0]));
    endcase
  endfunction

  // record bookkeeping
  typedef struct {
    logic [3:0] kind;
    logic [11:0] sym;
    logic [63:0] seq;
    logic [47:0] value;
    int epoch;
    longint unsigned pos;
    longint unsigned final_pos;
  } rec_t;

  typedef struct {
    longint unsigned key;
    bit had_prev;
    rec_t prev;
    rec_t rec;
  } prov_t;

  rec_t last_rec[longint unsigned];
  prov_t prov_q[$];
  longint unsigned spec_q[$];
  longint unsigned replay_q[SFH_NUM_SYMBOLS][$];
  longint unsigned applied_seq[SFH_NUM_SYMBOLS];
  int corr_q[$];
  logic [63:0] corr_limit;
  int epoch;
  logic [63:0] epoch_start;
  bit stale_all;
  longint unsigned rec_pos;
  int unsigned n_records;
  int unsigned n_kind[16];
  int unsigned n_evt[SFH_BLOCK_CNT];

  // walk finish rule of the interface: cycle by which each caught-up symbol must commit
  longint unsigned finish_due[int];
  int unsigned finish_armed;
  int unsigned finish_met;
  longint signed finish_margin = 64'sh7FFF_FFFF_FFFF_FFFF;

  function automatic longint unsigned rec_key(int e, logic [63:0] seq);
    return (longint'(e) << 48) | longint'(seq - spc_arb_epoch_start(e));
  endfunction

  function automatic string rec_text(rec_t r);
    return $sformatf("kind %0d sym %0d seq %0d value %h", r.kind, r.sym, r.seq, r.value);
  endfunction

  // a final message record against the model
  function automatic void check_final(rec_t r, string what);
    int known, noop, has, sym;
    longint unsigned value;
    if (spc_arb_expect(r.epoch, r.seq, known, noop, has, sym, value) != 0 || known == 0) begin
      fail($sformatf("%s record for a sequence number never delivered: %s", what, rec_text(r)));
      return;
    end
    if (noop != 0) fail($sformatf("%s record for a no-op message: %s", what, rec_text(r)));
    else if (sym != int'(r.sym))
      fail($sformatf("%s record symbol: expected %0d, seen %s", what, sym, rec_text(r)));
    else if (has == 0)
      fail($sformatf("%s record the model does not produce (stale symbol): %s", what, rec_text(r)));
    else if (48'(value) !== r.value)
      fail($sformatf("%s record value: expected %h, seen %s", what, 48'(value), rec_text(r)));
  endfunction

  function automatic void drop_if_last(longint unsigned key, longint unsigned pos);
    if (last_rec.exists(key) && last_rec[key].pos == pos) last_rec.delete(key);
  endfunction

  function automatic void void_speculative();
    foreach (spec_q[i]) begin
      longint unsigned key = spec_q[i];
      if (last_rec.exists(key) && last_rec[key].kind == SFH_RK_MSG_SPECULATIVE)
        last_rec.delete(key);
    end
    spec_q.delete();
  endfunction

  function automatic bit next_event(ev_kind_t kind, output ev_t e);
    while (events.size() > 0 && events[0].optional && events[0].kind != kind)
    void'(events.pop_front());
    if (events.size() == 0) return 1'b0;
    e = events.pop_front();
    if (e.kind != kind) begin
      fail($sformatf(
           "record kind %0d seen where the marker order expects event %s", rec_kind, e.kind.name()
           ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void take_record();
    rec_t r;
    ev_t  e;
    r.kind = rec_kind;
    r.sym = rec_sym;
    r.seq = rec_seq;
    r.value = rec_value;
    r.epoch = epoch;
    r.pos = rec_pos++;
    r.final_pos = NOT_FINAL;
    if (trace) $display("%0d record %0d %s hedge %0d", cycle, r.pos, rec_text(r), rec_hedge);
    n_records++;
    n_kind[rec_kind]++;

    if (corr_q.size() > 0 && rec_kind != SFH_RK_CORRECTION && (rec_kind == SFH_RK_MSG_PROVISIONAL
        || rec_kind == SFH_RK_VERDICT || rec_kind == SFH_RK_COMMIT || rec_kind == SFH_RK_LOST
        || rec_kind == SFH_RK_SESSION))
      fail($sformatf("%0d CORRECTION records missing before %s", corr_q.size(), rec_text(r)));

    case (rec_kind)
      SFH_RK_MSG_COMMITTED, SFH_RK_MSG_PROVISIONAL, SFH_RK_MSG_SPECULATIVE, SFH_RK_MSG_REPLAY: begin
        longint unsigned key;
        int known, noop, has, sym;
        longint unsigned value;
        prov_t p;
        if (stale_all) begin
          fail($sformatf("message record after every symbol became stale: %s", rec_text(r)));
          return;
        end
        case (rec_kind)
          SFH_RK_MSG_PROVISIONAL:
          if (rec_hedge != 2'd2)
            fail($sformatf("PROVISIONAL hedge class %0d, expected 2", rec_hedge));
          SFH_RK_MSG_SPECULATIVE, SFH_RK_MSG_REPLAY:
          if (rec_hedge != 2'd3)
            fail($sformatf("%0d record hedge class %0d, expected 3", rec_kind, rec_hedge));
          default:
          if (rec_hedge != 2'd1 && rec_hedge != 2'd3)
            fail($sformatf("COMMITTED hedge class %0d, expected 1 or 3", rec_hedge));
        endcase
        if (rec_seq < epoch_start) begin
          fail($sformatf("record below the session start %0d: %s", epoch_start, rec_text(r)));
          return;
        end
        key = rec_key(epoch, rec_seq);
        if (rec_kind != SFH_RK_MSG_PROVISIONAL) begin
          if (spc_arb_expect(epoch, rec_seq, known, noop, has, sym, value) != 0 || known == 0) begin
            fail($sformatf("record for a sequence number never delivered: %s", rec_text(r)));
            return;
          end
          if (noop != 0) fail($sformatf("record for a no-op message: %s", rec_text(r)));
          if (sym != int'(rec_sym))
            fail($sformatf("record symbol: expected %0d, seen %s", sym, rec_text(r)));
        end
        if (rec_kind == SFH_RK_MSG_COMMITTED) begin
          check_final(r, "COMMITTED");
          r.final_pos = r.pos;
          if (rec_seq > applied_seq[rec_sym]) applied_seq[rec_sym] = rec_seq;
        end

        // a message at or below its symbol's applied point produces no record
        if (rec_kind == SFH_RK_MSG_REPLAY) begin
          if (rec_seq <= applied_seq[rec_sym])
            fail($sformatf("REPLAY at or below the applied point %0d of its symbol: %s",
                           applied_seq[rec_sym], rec_text(r)));
          else applied_seq[rec_sym] = rec_seq;
        end
        p.key = key;
        p.had_prev = last_rec.exists(key);
        if (p.had_prev) p.prev = last_rec[key];
        p.rec = r;
        last_rec[key] = r;
        case (rec_kind)
          SFH_RK_MSG_PROVISIONAL: prov_q.push_back(p);
          SFH_RK_MSG_SPECULATIVE: spec_q.push_back(key);
          SFH_RK_MSG_REPLAY: replay_q[rec_sym].push_back(key);
          default: ;
        endcase
        if (rate_state == 1 || rate_state == 2)
          if (rec_kind == SFH_RK_MSG_REPLAY || (rec_kind == SFH_RK_MSG_COMMITTED && rec_hedge == 2'd3))
            rate_replays++;
      end

      SFH_RK_VERDICT: begin
        if (!next_event(EV_VERDICT, e)) begin
          fail($sformatf("VERDICT record with no cut-through frame pending: %s", rec_text(r)));
          return;
        end
        if (rec_seq !== e.seq || rec_value[15:0] !== e.value[15:0] || rec_value[47] !== e.good || rec_sym !== '0)
          fail($sformatf(
               "VERDICT: expected seq %0d count %0d good %0d sym 0, seen seq %0d count %0d good %0d sym %0d",
               e.seq,
               e.value[15:0],
               e.good,
               rec_seq,
               rec_value[15:0],
               rec_value[47],
               rec_sym
               ));
        if (!e.good) bad_verdicts++;
        if (e.good && check_finish) begin
          for (int s = 0; s < SFH_NUM_SYMBOLS; s++) begin
            longint unsigned seq_before;
            longint unsigned value_before;
            longint unsigned key;
            if (replay_q[s].size() == 0 || finish_due.exists(s)) continue;
            key = replay_q[s][replay_q[s].size()-1];
            if (spc_arb_before(epoch, s, e.seq, seq_before, value_before) != 1) continue;
            if (last_rec.exists(key) && last_rec[key].seq == seq_before) begin
              finish_due[s] = cycle + 2 * longint'(e.value[15:0]) + FINISH_SLACK;
              finish_armed++;
            end
          end
        end
        if (e.good) begin
          foreach (prov_q[i]) begin
            check_final(prov_q[i].rec, "PROVISIONAL after a good VERDICT");
            if (last_rec.exists(prov_q[i].key) && last_rec[prov_q[i].key].pos == prov_q[i].rec.pos)
              last_rec[prov_q[i].key].final_pos = r.pos;
          end
        end else begin
          bit seen[int];
          for (int i = prov_q.size() - 1; i >= 0; i--) begin
            if (last_rec.exists(
                    prov_q[i].key
                ) && last_rec[prov_q[i].key].pos == prov_q[i].rec.pos) begin
              if (prov_q[i].had_prev) last_rec[prov_q[i].key] = prov_q[i].prev;
              else last_rec.delete(prov_q[i].key);
            end
          end
          foreach (prov_q[i]) begin
            int s = int'(prov_q[i].rec.sym);
            if (!seen.exists(s)) begin
              seen[s] = 1'b1;
              corr_q.push_back(s);
            end
          end
          corr_limit = e.seq;
        end
        prov_q.delete();
      end

      SFH_RK_CORRECTION: begin
        longint unsigned seq_before;
        longint unsigned value_before;
        if (corr_q.size() == 0) begin
          fail($sformatf("CORRECTION with none expected: %s", rec_text(r)));
          return;
        end
        if (int'(rec_sym) != corr_q[0]) begin
          fail($sformatf("CORRECTION order: expected symbol %0d, seen %s", corr_q[0], rec_text(r)));
          return;
        end
        void'(corr_q.pop_front());
        if (spc_arb_before(epoch, int'(rec_sym), corr_limit, seq_before, value_before) != 1) begin
          seq_before   = 0;
          value_before = 0;
        end
        if (rec_seq !== seq_before || rec_value !== 48'(value_before))
          fail($sformatf(
               "CORRECTION of symbol %0d: expected seq %0d value %h, seen seq %0d value %h",
               rec_sym,
               seq_before,
               48'(value_before),
               rec_seq,
               rec_value
               ));
      end

      SFH_RK_COMMIT: begin
        if (!next_event(EV_COMMIT, e)) begin
          fail($sformatf("COMMIT with no last gap closed: %s", rec_text(r)));
          return;
        end
        if (rec_seq !== e.seq || rec_sym !== '0)
          fail($sformatf(
               "COMMIT: expected seq %0d sym 0, seen seq %0d sym %0d", e.seq, rec_seq, rec_sym));
        foreach (spec_q[i])
        if (last_rec.exists(
                spec_q[i]
            ) && last_rec[spec_q[i]].kind == SFH_RK_MSG_SPECULATIVE &&
                last_rec[spec_q[i]].final_pos == NOT_FINAL)
          last_rec[spec_q[i]].final_pos = r.pos;
        spec_q.delete();
      end

      SFH_RK_SYM_COMMIT: begin
        logic [63:0] top;
        int known, noop, has, sym;
        longint unsigned value;
        top = '0;
        if (rec_hedge != 2'd1) fail($sformatf("SYM_COMMIT hedge class %0d, expected 1", rec_hedge));
        if (replay_q[rec_sym].size() == 0)
          fail($sformatf("SYM_COMMIT with no REPLAY record since the last walk of its symbol: %s",
                         rec_text(r)));
        foreach (replay_q[rec_sym][i]) begin
          longint unsigned key = replay_q[rec_sym][i];
          if (last_rec.exists(key) && last_rec[key].kind == SFH_RK_MSG_REPLAY) begin
            check_final(last_rec[key], "REPLAY at SYM_COMMIT");
            last_rec[key].final_pos = r.pos;
            if (last_rec[key].seq > top) top = last_rec[key].seq;
          end
        end
        replay_q[rec_sym].delete();
        if (finish_due.exists(int'(rec_sym))) begin
          longint signed margin = longint'(finish_due[int'(rec_sym)]) - longint'(cycle);
          if (margin < finish_margin) finish_margin = margin;
          finish_met++;
          finish_due.delete(int'(rec_sym));
        end
        if (spc_arb_expect(
                epoch, rec_seq, known, noop, has, sym, value
            ) != 0 || known == 0 || noop != 0 || has == 0 || sym != int'(rec_sym))
          fail(
              $sformatf(
              "SYM_COMMIT at a sequence number that is not a message of the symbol: %s", rec_text(r)
              ));
        else if (rec_value !== 48'(value))
          fail($sformatf("SYM_COMMIT value: expected %h, seen %s", 48'(value), rec_text(r)));
        else if (rec_seq < top)
          fail($sformatf("SYM_COMMIT below its last REPLAY record %0d: %s", top, rec_text(r)));
        if (rec_seq > applied_seq[rec_sym]) applied_seq[rec_sym] = rec_seq;
      end

      SFH_RK_LOST: begin
        if (!next_event(EV_LOST, e)) begin
          fail($sformatf("LOST with no gap declared lost: %s", rec_text(r)));
          return;
        end
        if (rec_seq !== e.seq || rec_value !== e.value || rec_sym !== '0)
          fail($sformatf(
               "LOST: expected seq %0d length %0d sym 0, seen seq %0d length %0d sym %0d",
               e.seq,
               e.value,
               rec_seq,
               rec_value,
               rec_sym
               ));
        void_speculative();
        stale_all = 1'b1;
      end

      SFH_RK_SESSION: begin
        if (!next_event(EV_SESSION, e)) begin
          fail($sformatf("SESSION with no session change sent: %s", rec_text(r)));
          return;
        end
        if (rec_seq !== e.seq || rec_value !== e.value || rec_sym !== '0)
          fail($sformatf(
               "SESSION: expected session %h expected-low %h sym 0, seen %h %h sym %0d",
               e.seq,
               e.value,
               rec_seq,
               rec_value,
               rec_sym
               ));
        void_speculative();
        stale_all = 1'b1;
        epoch++;
        if (epoch < spc_arb_epochs()) epoch_start = spc_arb_epoch_start(epoch);
        else fail("more SESSION records than session changes");
      end

      default: fail($sformatf("unexpected record kind %0d: %s", rec_kind, rec_text(r)));
    endcase
  endfunction

  int unsigned exp_done_count;
  always @(posedge clk) if (exp_wr_valid && exp_wr_done === 1'b1) exp_done_count++;

  int unsigned accept_low_run;

  // host slot requests and their empty issue slots
  longint unsigned slot_due[$];

  // monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles && max_cycles != 0) begin
      $display("FAIL spc_%s: seed %0d: watchdog at cycle %0d", test_name, seed, cycle);
      $finish;
    end
    if (running) begin
      if (in_valid && in_ready === 1'b1) take_item(in_data, cur_tag);
      if ($isunknown(in_ready)) fail("in_ready is X");
      if ($isunknown(fvi_valid)) fail("fvi_valid is X");
      if ($isunknown(rec_valid)) fail("rec_valid is X");
      // out_accept is sampled through a flop, so one more item may follow its fall
      if (fvi_valid === 1'b1 && out_accept !== 1'b1 && accept_low_run > 0)
        fail($sformatf(
             "fvi_valid while out_accept is low (out_accept %0d cycles low so far)",
             accept_low_run + 1
             ));
      accept_low_run = out_accept === 1'b1 ? 0 : accept_low_run + 1;
      if (rec_valid === 1'b1) take_record();
      foreach (finish_due[s])
      if (finish_due[s] < cycle) begin
        fail($sformatf("symbol %0d caught up with its walk but has no SYM_COMMIT by cycle %0d",
                       s, finish_due[s]));
        finish_due.delete(s);
      end
      for (int b = 0; b < SFH_BLOCK_CNT; b++) if (spc_block_evt[b] === 1'b1) n_evt[b]++;

      if (slot_due.size() > 0 && fvi_valid === 1'b0 && slot_due[0] - SLOT_WINDOW < cycle)
        void'(slot_due.pop_front());
      if (slot_due.size() > 0 && slot_due[0] < cycle)
        fail($sformatf(
             "no empty issue slot within %0d cycles of the host request at cycle %0d",
             SLOT_WINDOW,
             slot_due[0] - SLOT_WINDOW
             ));
      if (fv_host_slot_req === 1'b1) slot_due.push_back(cycle + SLOT_WINDOW);
      if (out_host_slot_req === 1'b1) slot_due.push_back(cycle + SLOT_WINDOW);

      if (rate_state == 1 && spc_walks_pending === 1'b1) rate_state = 2;
      else if (rate_state == 2 && spc_walks_pending === 1'b0) begin
        rate_state = 3;
        rate_t1 = cycle;
      end
    end
  end

  // messages linked after waiting in the input register, with the reason they waited
  int unsigned held_linked;
  int unsigned closing_linked;
  bit s1_waited;
  bit s1_other;
  bit s1_closing;

  always @(negedge clk) begin
    if (running && rst_n) begin
      if (u_spc.s1_valid && !u_spc.s1_marker && u_spc.l_take && u_spc.u_decide.do_append &&
          u_spc.l_cv && s1_waited) begin
        if (s1_other) held_linked++;
        if (s1_closing) closing_linked++;
      end
      if (u_spc.load) begin
        {s1_waited, s1_other, s1_closing} = '0;
      end else if (u_spc.s1_valid && !u_spc.l_take) begin
        s1_waited = 1'b1;
        if (in_valid && in_data[SFH_ITEM_SYM_LSB+:SFH_SYM_W] != u_spc.s1_sym) s1_other = 1'b1;
        if (u_spc.u_replay.u_walk.hold_sym) s1_closing = 1'b1;
      end
    end
  end

  // scan ends decided while an all-no-op frame is being taken
  always @(negedge clk) if (running && rst_n && noop_frame_open && u_spc.scan_end) noop_scan_end++;

  // every running walk context has read its rows below expected, and one runs
  function automatic bit walks_caught();
    bit any = 1'b0;
    for (int c = 0; c < 4; c++)
      if (u_spc.u_replay.u_walk.cst_q[c] == u_spc.u_replay.u_walk.CST_RUN) begin
        if (!u_spc.u_replay.u_walk.caught[c]) return 1'b0;
        any = 1'b1;
      end
    return any;
  endfunction

  // out_accept in spells, and host band-write requests
  bit accept_low;
  always @(negedge clk) begin
    if (running) begin
      if (accept_low) accept_low = urand(100) >= 25;
      else accept_low = urand(1000) < 10 * accept_low_pct / 4;
      out_accept = !accept_low;
      out_host_slot_req = urand(1000) < host_req_per_mille;
    end
  end

  // item driver

  task automatic drive_items();
    bit [SFH_ITEM_W-1:0] d;
    int idle;
    int tag;
    int unsigned seen;
    longint unsigned since;
    for (int i = 0; i < int'(n_items) && (!failed || show_limit > 0); i++) begin
      spc_arb_item(i, d, idle, tag);
      if (idle < 0) idle = urand(100) < idle_pct ? 1 + int'(urand(idle_max)) : 0;
      in_valid = 1'b0;
      repeat (idle) @(negedge clk);
      if (tag == 2) begin
        since = cycle;
        while (spc_walks_pending !== 1'b1 && cycle - since < HOLD_LIMIT) @(negedge clk);
      end
      if (tag == 4) begin
        since = cycle;
        while (!walks_caught() && cycle - since < CAUGHT_LIMIT) @(negedge clk);
      end
      in_valid = 1'b1;
      in_data = d;
      cur_tag = tag;
      seen = items_accepted;
      since = cycle;
      do begin
        @(negedge clk);
        if (cycle - since > STALL_LIMIT) begin
          fail($sformatf("item %0d not taken for %0d cycles", i, STALL_LIMIT));
          in_valid = 1'b0;
          return;
        end
      end while (items_accepted == seen);
    end
    in_valid = 1'b0;
    in_data  = '0;
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    longint unsigned since = cycle;
    while (quiet < QUIET_CYCLES && (!failed || show_limit > 0)) begin
      @(negedge clk);
      if (spc_walks_pending === 1'b0 && rec_valid === 1'b0 && fvi_valid === 1'b0) quiet++;
      else quiet = 0;
      if (cycle - since > QUIET_LIMIT) begin
        fail($sformatf("not quiet %0d cycles after the last item", QUIET_LIMIT));
        break;
      end
    end
  endtask

  task automatic load_exp();
    int n;
    int table_index;
    int addr;
    int data;
    int unsigned seen;
    n = spc_arb_exp_count();
    for (int i = 0; i < n && !failed; i++) begin
      int waited = 0;
      spc_arb_exp_get(i, table_index, addr, data);
      exp_wr_valid = 1'b1;
      exp_wr_table = 2'(table_index);
      exp_wr_addr = SFH_EXP_ADDR_W'(addr);
      exp_wr_data = SFH_ALPHA_W'(data);
      seen = exp_done_count;
      do begin
        @(negedge clk);
        if (++waited > EXP_WAIT)
          fail($sformatf("exp write %0d not done within %0d cycles", i, EXP_WAIT));
      end while (exp_done_count == seen && !failed);
      exp_wr_valid = 1'b0;
    end
  endtask

  // checks once the stream is quiet
  task automatic end_checks();
    longint unsigned last_final[int];
    longint unsigned last_pos[int];
    logic [63:0] last_seq[int];
    logic [47:0] last_value[int];
    int n_ep = spc_arb_epochs();
    int stale;
    int fv_valid;
    longint unsigned applied;
    longint unsigned value;

    while (events.size() > 0 && events[0].optional) void'(events.pop_front());
    if (events.size() > 0)
      fail($sformatf(
           "%0d marker records missing, the first %s at seq %0d",
           events.size(),
           events[0].kind.name(),
           events[0].seq
           ));
    if (corr_q.size() > 0) fail($sformatf("%0d CORRECTION records missing", corr_q.size()));
    if (prov_q.size() > 0)
      fail($sformatf("%0d PROVISIONAL records with no VERDICT", prov_q.size()));
    if (spec_q.size() > 0)
      fail($sformatf(
           "%0d SPECULATIVE records with no COMMIT, the first %s",
           spec_q.size(),
           rec_text(
               last_rec[spec_q[0]]
           )
           ));
    for (int s = 0; s < SFH_NUM_SYMBOLS; s++)
      if (replay_q[s].size() > 0) begin
        fail($sformatf("symbol %0d has %0d REPLAY records with no SYM_COMMIT", s, replay_q[s].size()
             ));
        break;
      end
    if (epoch != n_ep - 1)
      fail($sformatf("%0d SESSION records for %0d session changes", epoch, n_ep - 1));

    // every delivered sequence number against the model, and per-symbol order
    for (int e = 0; e < n_ep && go(); e++) begin
      last_final.delete();
      last_pos.delete();
      last_seq.delete();
      last_value.delete();
      for (longint unsigned s = spc_arb_epoch_start(e); s < spc_arb_epoch_end(e) && go(); s++) begin
        int known, noop, has, sym;
        longint unsigned v;
        longint unsigned key;
        void'(spc_arb_expect(e, s, known, noop, has, sym, v));
        key = rec_key(e, s);
        if (has != 0 && !last_rec.exists(key))
          fail($sformatf(
               "no record for seq %0d (session %0d, symbol %0d, expected value %h)",
               s,
               e,
               sym,
               48'(v)
               ));
        else if (has == 0 && last_rec.exists(key))
          fail($sformatf("record the model does not produce: %s", rec_text(last_rec[key])));
        else if (has != 0) begin
          rec_t r = last_rec[key];
          check_final(r, "last");
          if (r.final_pos == NOT_FINAL)
            fail($sformatf("last record of seq %0d never became final: %s", s, rec_text(r)));
          else if (last_pos.exists(
                  sym
              ) && (r.final_pos < last_final[sym] ||
                    (r.final_pos == last_final[sym] && r.pos < last_pos[sym])))
            fail($sformatf(
                 "committed records of symbol %0d out of order: seq %0d is record %0d (final at %0d), an earlier seq %0d is record %0d (final at %0d)",
                 sym,
                 s,
                 r.pos,
                 r.final_pos,
                 last_seq[sym],
                 last_pos[sym],
                 last_final[sym]
                 ));
          last_final[sym] = r.final_pos;
          last_pos[sym]   = r.pos;
          last_seq[sym]   = s;
          last_value[sym] = r.value;
        end
      end
    end

    // final state per symbol in the last session
    for (int s = 0; s < SFH_NUM_SYMBOLS && go(); s++) begin
      spc_arb_final(s, stale, applied, value, fv_valid);
      if (stale != 0 || applied == 0) continue;
      if (!last_seq.exists(s))
        fail($sformatf("symbol %0d: no final record, model applied point %0d", s, applied));
      else if (last_seq[s] != applied || last_value[s] !== 48'(value))
        fail($sformatf(
             "symbol %0d final: expected seq %0d value %h, seen seq %0d value %h",
             s,
             applied,
             48'(value),
             last_seq[s],
             last_value[s]
             ));
    end

    if (go() && spc_commit !== mirror_expected)
      fail($sformatf(
           "spc_commit %0d, expected %0d with no gap open and no walk", spc_commit, mirror_expected
           ));
    if (go() && spc_walk_low !== spc_commit)
      fail($sformatf(
           "spc_walk_low %0d, expected spc_commit %0d with no walk", spc_walk_low, spc_commit));

    // symbol states through the clean query
    for (int s = 0; s < SFH_NUM_SYMBOLS && go(); s++) begin
      clean_query_sym = SFH_SYM_W'(s);
      @(negedge clk);
      @(negedge clk);
      spc_arb_final(s, stale, applied, value, fv_valid);
      if (clean_query_clean !== (stale == 0))
        fail($sformatf(
             "clean query of symbol %0d: expected %0d, seen %b", s, stale == 0, clean_query_clean));
    end

    if (go() && n_evt[SFH_BC_FLIPS] != n_kind[SFH_RK_COMMIT])
      fail($sformatf(
           "FLIPS events %0d for %0d COMMIT records", n_evt[SFH_BC_FLIPS], n_kind[SFH_RK_COMMIT]));
    if (go() && n_evt[SFH_BC_WALKS] != n_kind[SFH_RK_SYM_COMMIT])
      fail($sformatf(
           "WALKS events %0d for %0d SYM_COMMIT records",
           n_evt[SFH_BC_WALKS],
           n_kind[SFH_RK_SYM_COMMIT]
           ));
    if (go() && n_evt[SFH_BC_REPLAYED] < n_kind[SFH_RK_MSG_REPLAY])
      fail($sformatf(
           "REPLAYED events %0d below %0d REPLAY records",
           n_evt[SFH_BC_REPLAYED],
           n_kind[SFH_RK_MSG_REPLAY]
           ));
    if (go() && n_evt[SFH_BC_LATE_SNAPS] != 0)
      fail($sformatf("%0d LATE_SNAPS events with no snapshot", n_evt[SFH_BC_LATE_SNAPS]));
    for (int b = 0; b < SFH_BLOCK_CNT && go(); b++)
      if (b != SFH_BC_FLIPS && b != SFH_BC_WALKS && b != SFH_BC_REPLAYED && b != SFH_BC_LATE_SNAPS && n_evt[b] != 0)
        fail($sformatf("block event %0d pulsed by sfh_spc", b));

    // the scenario must have reached what it is about
    if (go() && need_bad_verdict && bad_verdicts == 0) fail("no bad VERDICT");
    if (go() && need_correction && n_kind[SFH_RK_CORRECTION] == 0) fail("no CORRECTION record");
    if (go() && need_commit && n_kind[SFH_RK_COMMIT] == 0) fail("no COMMIT record");
    if (go() && need_walk && n_kind[SFH_RK_SYM_COMMIT] == 0) fail("no walk finished");
    if (go() && need_lost && n_kind[SFH_RK_LOST] == 0) fail("no LOST record");
    if (go() && need_session && n_kind[SFH_RK_SESSION] == 0) fail("no SESSION record");
    if (go() && need_live_in_walk && live_in_walk == 0)
      fail("no live message while walks were pending");
    if (go() && need_bad_in_walk && bad_in_walk == 0)
      fail("no bad cut-through frame while walks were pending");
    if (go() && need_gap_in_walk && gap_in_walk == 0)
      fail("no gap opened while walks were pending");
    if (go() && need_held_linked && held_linked == 0)
      fail("no held message linked while another symbol waited at the input");
    if (go() && need_closing_linked && closing_linked == 0)
      fail("no message linked after waiting behind a walk that ended at a new gap");
    if (go() && need_noop_cut && (noop_plain == 0 || noop_in_scan == 0))
      fail($sformatf(
           "all-no-op bad frames: %0d with no gap, scan or walk, %0d while the scan ran after the last gap, one of each needed",
           noop_plain,
           noop_in_scan
           ));
    if (go() && check_finish && finish_met == 0)
      fail("no walk caught up with a cut-through frame before it finished");
  endtask

  task automatic configure();
    idle_pct = 20;
    idle_max = 6;
    accept_low_pct = 10;
    host_req_per_mille = 2;
    measure_rate = 1'b0;
    random_knobs = 1'b0;
    {need_bad_verdict, need_correction, need_commit, need_walk, need_lost, need_session} = '0;
    {need_live_in_walk, need_bad_in_walk, need_gap_in_walk, check_finish} = '0;
    {need_held_linked, need_closing_linked, need_noop_cut} = '0;
    scenario = test_name;
  endtask

  function automatic void test_cut_through();
    need_bad_verdict = 1'b1;
    need_correction  = 1'b1;
  endfunction

  function automatic void test_gap_in_order();
    need_commit = 1'b1;
  endfunction

  function automatic void test_gap_reverse_partial();
    need_commit = 1'b1;
    need_walk   = 1'b1;
  endfunction

  function automatic void test_walk_live();
    need_walk = 1'b1;
    need_live_in_walk = 1'b1;
    idle_pct = 5;
  endfunction

  function automatic void test_dr02_reverse_fill();
    need_commit = 1'b1;
    need_walk   = 1'b1;
  endfunction

  function automatic void test_dr06_bad_append();
    need_walk = 1'b1;
    need_bad_in_walk = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
  endfunction

  function automatic void test_dr08_gap_in_walk();
    need_walk = 1'b1;
    need_gap_in_walk = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
  endfunction

  function automatic void test_lost_gap();
    need_lost = 1'b1;
  endfunction

  function automatic void test_session_change();
    need_session = 1'b1;
  endfunction

  // the random knobs are drawn by the main process, so its seeded sequence is kept
  function automatic void test_random_a();
    scenario = "random";
    need_commit = 1'b1;
    random_knobs = 1'b1;
  endfunction

  function automatic void test_random_b();
    test_random_a();
  endfunction

  function automatic void test_random_c();
    test_random_a();
  endfunction

  function automatic void test_replay_rate();
    need_walk = 1'b1;
    measure_rate = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
    host_req_per_mille = 0;
  endfunction

  function automatic void test_replay_chain();
    need_walk = 1'b1;
    need_live_in_walk = 1'b1;
    measure_rate = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
    host_req_per_mille = 0;
  endfunction

  function automatic void test_busy_finish();
    need_walk = 1'b1;
    need_live_in_walk = 1'b1;
    check_finish = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
    host_req_per_mille = 0;
  endfunction

  function automatic void test_dr41_held_input();
    need_walk = 1'b1;
    need_held_linked = 1'b1;
    idle_pct = 0;
    accept_low_pct = 20;
    host_req_per_mille = 60;
  endfunction

  function automatic void test_dr41_closing_gap();
    need_walk = 1'b1;
    need_gap_in_walk = 1'b1;
    need_closing_linked = 1'b1;
    idle_pct = 0;
    accept_low_pct = 0;
    host_req_per_mille = 0;
  endfunction

  function automatic void test_noop_cut_bad();
    need_bad_verdict = 1'b1;
    need_commit = 1'b1;
    need_noop_cut = 1'b1;
  endfunction

  // one process per test, and the main process checks that a test claimed the name
  bit test_go = 1'b0;
  int unsigned tests_claimed = 0;

`define SFH_SPC_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      tests_claimed++; \
      test_``name(); \
    end \
  end

  `SFH_SPC_TEST(cut_through)
  `SFH_SPC_TEST(gap_in_order)
  `SFH_SPC_TEST(gap_reverse_partial)
  `SFH_SPC_TEST(walk_live)
  `SFH_SPC_TEST(dr02_reverse_fill)
  `SFH_SPC_TEST(dr06_bad_append)
  `SFH_SPC_TEST(dr08_gap_in_walk)
  `SFH_SPC_TEST(lost_gap)
  `SFH_SPC_TEST(session_change)
  `SFH_SPC_TEST(random_a)
  `SFH_SPC_TEST(random_b)
  `SFH_SPC_TEST(random_c)
  `SFH_SPC_TEST(replay_rate)
  `SFH_SPC_TEST(replay_chain)
  `SFH_SPC_TEST(busy_finish)
  `SFH_SPC_TEST(dr41_held_input)
  `SFH_SPC_TEST(dr41_closing_gap)
  `SFH_SPC_TEST(noop_cut_bad)

  initial begin
    string reason;
    if (!$value$plusargs("test=%s", test_name)) test_name = "none";
    if (!$value$plusargs("seed=%d", seed)) begin
      $display("FAIL spc_%s: no +seed given", test_name);
      $finish;
    end
    void'($urandom(seed));
    if (!$value$plusargs("show=%d", show_limit)) show_limit = 0;
    trace = $test$plusargs("trace");
    configure();
    failed = 1'b0;
    running = 1'b0;
    max_cycles = 0;
    in_valid = 1'b0;
    in_data = '0;
    out_accept = 1'b1;
    out_host_slot_req = 1'b0;
    cfg_init_stale = 1'b0;
    sweep_active = 1'b0;
    sweep_addr = '0;
    sweep_done = 1'b0;
    clean_query_sym = '0;
    exp_wr_valid = 1'b0;
    exp_wr_table = '0;
    exp_wr_addr = '0;
    exp_wr_data = '0;
    rate_state = 0;
    for (int g = 0; g < SFH_NUM_GAPS; g++) mirror_state[g] = SFH_GAP_FREE;

    test_go = 1'b1;
    @(negedge clk);
    if (tests_claimed == 0) begin
      $display("FAIL spc_%s: seed %0d: unknown test", test_name, seed);
      $finish;
    end
    if (random_knobs) begin
      idle_pct = 15 + urand(30);
      accept_low_pct = urand(30);
      host_req_per_mille = urand(10);
    end

    spc_arb_symbols(SFH_NUM_SYMBOLS);
    if (spc_arb_build(scenario, seed) != 0) begin
      $display("FAIL spc_%s: seed %0d: scenario not built: %s", test_name, seed, spc_arb_error());
      $finish;
    end
    n_items = int'(spc_arb_item_count());
    epoch = 0;
    epoch_start = spc_arb_epoch_start(0);
    mirror_expected = epoch_start;
    max_cycles = 64'(SWEEP_CYCLES) + 40000 + 64'(n_items) * 60 + 64'(QUIET_LIMIT);
    void'($value$plusargs("max_cycles=%d", max_cycles));

    // reset and sweep, the first negedge was taken by the test claim
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    sweep_active = 1'b1;
    for (int a = 0; a < SWEEP_CYCLES; a++) begin
      sweep_addr = SFH_SYM_W'(a);
      @(negedge clk);
    end
    sweep_active = 1'b0;
    sweep_addr = '0;
    sweep_done = 1'b1;
    running = 1'b1;
    repeat (4) @(negedge clk);

    load_exp();
    drive_items();
    wait_quiet();
    if (!failed || show_limit > 0) end_checks();

    if (measure_rate && go()) begin
      real rate;
      real live_rate;
      if (rate_state != 3) fail("replay interval never ended");
      else begin
        rate = real'(rate_replays) / real'(rate_t1 - rate_t0);
        live_rate = real'(rate_live) / real'(rate_t1 - rate_t0);
        reason = $sformatf("replay rate %.3f, live rate %.3f over %0d cycles", rate, live_rate,
                           rate_t1 - rate_t0);
        $display("%s", reason);
        if (live_rate < MIN_LIVE_RATE)
          fail($sformatf("live items below %.2f per cycle: %s", MIN_LIVE_RATE, reason));
        else if (rate < MIN_REPLAY_RATE)
          fail($sformatf("replayed records per cycle below %.2f: %s", MIN_REPLAY_RATE, reason));
      end
    end

    if (failed) $display("FAIL spc_%s: seed %0d: %s", test_name, seed, fail_reason);
    else
      $display(
          "PASS spc_%s (seed %0d, %0d items, %0d records, %0d commits, %0d walks, %0d corrections%s%s%s%s)",
          test_name,
          seed,
          n_items,
          n_records,
          n_kind[SFH_RK_COMMIT],
          n_kind[SFH_RK_SYM_COMMIT],
          n_kind[SFH_RK_CORRECTION],
          measure_rate ? {", ", reason} : "",
          check_finish ? $sformatf(", %0d finishes bounded, least margin %0d cycles", finish_met,
                                   finish_margin) : "",
          need_closing_linked ? $sformatf(", %0d messages linked after a closing walk", closing_linked) : "",
          need_noop_cut ? $sformatf(
              ", all-no-op bad frames: %0d plain, %0d in a scan, %0d scan ends inside one",
              noop_plain,
              noop_in_scan,
              noop_scan_end
          ) : ""
      );
    $finish;
  end

endmodule
