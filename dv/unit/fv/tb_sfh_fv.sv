module tb_sfh_fv;
  import sfh_dpi_pkg::*;

  localparam int OP_APPLY = 0;
  localparam int OP_READ = 1;
  localparam int OP_SNAP = 2;
  localparam int OP_MARK = 3;
  localparam int LATENCY_LIMIT = 64;
  localparam int SWEEP_CYCLES = 4096;
  localparam longint unsigned TICK_WRAP = 64'h1_0000_0000;
  localparam longint unsigned FULL_DECAY_DT = 64'h4000_0000;

  // state entry of sfh_fv, the model's entry with the high tick half at bit 274
  typedef bit [305:0] fv_state_t;

  import "DPI-C" function void tb_fv_model_reset();
  import "DPI-C" function void tb_fv_apb_write(
    input int unsigned addr,
    input int unsigned data
  );
  import "DPI-C" function int tb_fv_apply(
    inout fv_state_t st,
    input int action,
    input longint unsigned seq,
    input int unsigned price,
    input int unsigned size,
    input longint unsigned tick
  );
  import "DPI-C" function int tb_fv_snap(
    inout fv_state_t st,
    input longint unsigned n,
    input int unsigned bid,
    input int unsigned bid_size,
    input int unsigned ask,
    input int unsigned ask_size,
    input longint unsigned tick
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic fvi_valid;
  logic [2:0] fvi_op;
  logic [11:0] fvi_sym;
  logic fvi_rd_bank;
  logic fvi_wr_bank;
  logic [63:0] fvi_seq;
  logic [2:0] fvi_action;
  logic [31:0] fvi_price;
  logic [31:0] fvi_size;
  logic [63:0] fvi_tick;
  logic fvi_tick_low;
  logic [31:0] fvi_ask_price;
  logic [31:0] fvi_ask_size;
  logic [3:0] fvi_kind;
  logic [1:0] fvi_hedge;

  wire rec_valid;
  wire [3:0] rec_kind;
  wire [11:0] rec_sym;
  wire [63:0] rec_seq;
  wire [47:0] rec_value;
  wire [1:0] rec_hedge;

  logic exp_wr_valid;
  logic [1:0] exp_wr_table;
  logic [9:0] exp_wr_addr;
  logic [24:0] exp_wr_data;
  wire exp_wr_done;
  wire host_slot_req;

  logic sweep_active;
  logic [11:0] sweep_addr;

  sfh_fv dut (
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
      .host_slot_req(host_slot_req),
      .sweep_active (sweep_active),
      .sweep_addr   (sweep_addr)
  );

  always #1.28 clk = ~clk;

  // expected records
  typedef struct {
    logic [3:0] kind;
    logic [11:0] sym;
    logic [63:0] seq;
    logic [47:0] value;
    bit check_value;
    logic [1:0] hedge;
    longint unsigned cycle = 0;
  } rec_t;

  rec_t expected[$];
  fv_state_t shadow[2][4096];
  bit fv_unknown[2][4096];
  logic [63:0] next_seq[4096];
  logic [63:0] last_tick[4096];

  string test_name;
  int unsigned seed;
  int unsigned n_items;
  int unsigned n_symbols;
  int unsigned idle_pct;
  int unsigned burst_pct;
  int unsigned snap_pct;
  int unsigned read_pct;
  int unsigned mark_pct;
  int unsigned stale_seq_pct;
  int unsigned flip_pct;
  int unsigned exp_pct;
  int unsigned big_dt_pct;
  int unsigned row_pct;
  int unsigned quiet_runs;
  int unsigned row_items;
  int unsigned ref_rows;
  int unsigned quiet_rows;
  bit venue_mode;
  int unsigned venue_exp[int unsigned];
  longint unsigned venue_cycle;
  longint unsigned venue_seq[$];
  int venue_action[$];
  int venue_symbol[$];
  int unsigned venue_price[$];
  int unsigned venue_size[$];
  int unsigned venue_tick[$];
  longint unsigned cycle = 0;
  longint unsigned watchdog;
  int unsigned records_seen;
  int unsigned items_sent;
  int unsigned suppressed;
  int unsigned exp_writes;
  bit failed;
  bit trace;
  string fail_reason;

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = reason;
    end
  endfunction

  function automatic int unsigned urand(int unsigned n);
    return n == 0 ? 0 : $urandom % n;
  endfunction

  // record check
  always @(posedge clk) begin
    if (rst_n && rec_valid === 1'b1) begin
      rec_t e;
      records_seen++;
      if (expected.size() == 0) begin
        fail($sformatf(
             "cycle %0d: record kind %0d sym %0d seq %0d with none expected",
             cycle,
             rec_kind,
             rec_sym,
             rec_seq
             ));
      end else begin
        e = expected.pop_front();
        if (rec_kind !== e.kind || rec_sym !== e.sym || rec_seq !== e.seq || rec_hedge !== e.hedge
            || (e.check_value && rec_value !== e.value))
          fail($sformatf(
               "cycle %0d: expected kind %0d sym %0d seq %0d value %h hedge %0d, seen kind %0d sym %0d seq %0d value %h hedge %0d",
               cycle,
               e.kind,
               e.sym,
               e.seq,
               e.value,
               e.hedge,
               rec_kind,
               rec_sym,
               rec_seq,
               rec_value,
               rec_hedge
               ));
      end
    end else if (rst_n && rec_valid !== 1'b0 && !sweep_active) begin
      fail($sformatf("cycle %0d: rec_valid is %b", cycle, rec_valid));
    end
    if (expected.size() > 0 && cycle - expected[0].cycle > 64'(LATENCY_LIMIT))
      fail($sformatf(
           "cycle %0d: no record for the item of cycle %0d (kind %0d sym %0d seq %0d)",
           cycle,
           expected[0].cycle,
           expected[0].kind,
           expected[0].sym,
           expected[0].seq
           ));
  end

  always @(posedge clk) begin
    if (trace && (host_slot_req === 1'b1 || exp_wr_done === 1'b1 || exp_wr_valid))
      $display(
          "exp cycle %0d valid %0d table %0d addr %0d req %0d done %0d fvi_valid %0d",
          cycle,
          exp_wr_valid,
          exp_wr_table,
          exp_wr_addr,
          host_slot_req,
          exp_wr_done,
          fvi_valid
      );
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("FAIL unit_fv_%s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  task automatic idle_inputs();
    fvi_valid = 1'b0;
    fvi_op = '0;
    fvi_sym = '0;
    fvi_rd_bank = 1'b0;
    fvi_wr_bank = 1'b0;
    fvi_seq = '0;
    fvi_action = '0;
    fvi_price = '0;
    fvi_size = '0;
    fvi_tick = '0;
    fvi_tick_low = 1'b0;
    fvi_ask_price = '0;
    fvi_ask_size = '0;
    fvi_kind = '0;
    fvi_hedge = '0;
  endtask

  // next tick of a symbol: mostly small steps, sometimes a quiet spell or a step back
  function automatic logic [63:0] next_tick(logic [63:0] last);
    if (urand(100) >= big_dt_pct) return last + 64'(urand(12));
    quiet_runs++;
    case (urand(6))
      0: return last + FULL_DECAY_DT - 64'(1 + urand(2));
      1: return last + TICK_WRAP + 64'(urand(12));
      2: return last + TICK_WRAP * 64'(1 + urand(1 << 20)) + 64'(urand(12));
      3: return {last[63:32] + 32'(urand(2)), 32'hFFFF_FFF8};
      4: return last - 64'(1 + urand(1 << 20));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // newest whole tick issued on an apply or snapshot item
  logic [63:0] ref_tick = '0;

  // a replayed row keeps the low tick half and is completed as the tick nearest the newest whole
  // tick, so a row more than 2^31 ticks from it is outside the operating condition and counted
  function automatic logic [63:0] completed_tick(logic [63:0] tick);
    logic [31:0] low;
    logic [31:0] diff;
    logic [63:0] full;
    low  = tick[31:0];
    diff = low - ref_tick[31:0];
    if (diff[31]) full = {ref_tick[63:32] - 32'(low > ref_tick[31:0]), low};
    else full = {ref_tick[63:32] + 32'(low < ref_tick[31:0]), low};
    if (full != tick) ref_rows++;
    return full;
  endfunction

  // the frame decoder and the fair-value reference each keep their own model
  function automatic void model_apb_write(int unsigned addr, int unsigned data);
    sfh_dpi_apb_write(addr, data);
    tb_fv_apb_write(addr, data);
  endfunction

  // one item, with its expected record computed from the shadow in issue order
  task automatic issue(int op, int sym, bit rd_bank, bit wr_bank);
    fv_state_t st;
    rec_t e;
    int rec;
    logic [63:0] seq;
    logic [63:0] tick;
    logic [63:0] row_tick;
    int action;

    st = shadow[rd_bank][sym];
    e.sym = 12'(sym);
    e.kind = 4'(urand(4));
    e.hedge = 2'(urand(4));
    e.cycle = cycle;
    e.check_value = 1'b1;
    fvi_valid = 1'b1;
    fvi_op = 3'(op);
    fvi_sym = 12'(sym);
    fvi_rd_bank = rd_bank;
    fvi_wr_bank = wr_bank;
    fvi_kind = e.kind;
    fvi_hedge = e.hedge;
    fvi_action = '0;
    fvi_price = $urandom;
    fvi_size = $urandom;
    fvi_tick = {$urandom, $urandom};
    fvi_ask_price = $urandom;
    fvi_ask_size = $urandom;
    fvi_seq = {$urandom, $urandom};

    case (op)
      OP_APPLY: begin
        if (urand(100) < stale_seq_pct && st[271:208] != 0) seq = st[271:208] - 64'(urand(3));
        else seq = next_seq[sym] + 64'(1 + urand(3));
        if (seq > next_seq[sym]) next_seq[sym] = seq;
        tick = next_tick(last_tick[sym]);
        if (urand(100) < row_pct) begin
          row_items++;
          fvi_tick_low = 1'b1;
          fvi_tick = {$urandom, tick[31:0]};
          row_tick = completed_tick(tick);
          if (st[273] && row_tick == tick && tick - {st[305:274], st[207:176]} >= TICK_WRAP)
            quiet_rows++;
          tick = row_tick;
        end else begin
          fvi_tick = tick;
          ref_tick = tick;
        end
        last_tick[sym] = tick;
        action = urand(10);
        action = action < 4 ? 1 : action < 8 ? 2 : action < 9 ? 3 : 0;
        fvi_seq = seq;
        fvi_action = 3'(action);
        fvi_price = 32'd20000 + 32'(urand(40));
        fvi_size = urand(20) == 0 ? 32'd0 : 32'(1 + urand(3000));
        rec = tb_fv_apply(st, action, seq, fvi_price, fvi_size, tick);
        shadow[wr_bank][sym] = st;
        fv_unknown[wr_bank][sym] = fv_unknown[rd_bank][sym] && !st[272];
        e.seq = seq;
        e.value = st[175:128];
        e.check_value = !fv_unknown[wr_bank][sym];
        if (rec != 0) expected.push_back(e);
        else suppressed++;
      end
      OP_READ: begin
        e.seq = st[271:208];
        e.value = st[175:128];
        e.check_value = !fv_unknown[rd_bank][sym];
        expected.push_back(e);
      end
      OP_SNAP: begin
        seq = next_seq[sym] + 64'(urand(4));
        next_seq[sym] = seq;
        fvi_seq = seq;
        fvi_action = 3'd4;
        fvi_price = 32'd20000 + 32'(urand(20));
        fvi_size = urand(8) == 0 ? 32'd0 : 32'(1 + urand(3000));
        fvi_ask_price = 32'd20020 + 32'(urand(20));
        fvi_ask_size = 32'(1 + urand(3000));
        last_tick[sym] = next_tick(last_tick[sym]);
        fvi_tick = last_tick[sym];
        ref_tick = fvi_tick;
        void'(tb_fv_snap(st, seq, fvi_price, fvi_size, fvi_ask_price, fvi_ask_size, fvi_tick));
        shadow[wr_bank][sym] = st;
        e.seq = seq;
        e.value = st[175:128];
        // the fv field of a snapshot with no microprice is not specified
        fv_unknown[wr_bank][sym] = !st[272];
        e.check_value = st[272];
        expected.push_back(e);
      end
      default: begin
        e.seq   = fvi_seq;
        e.value = {fvi_size[15:0], fvi_price};
        expected.push_back(e);
      end
    endcase
    if (trace)
      $display(
          "item cycle %0d op %0d sym %0d rd %0d wr %0d seq %0d action %0d price %0d size %0d tick %0d ask %0d/%0d -> fv %h valid %0d tick %0d",
          cycle,
          op,
          sym,
          rd_bank,
          wr_bank,
          fvi_seq,
          fvi_action,
          fvi_price,
          fvi_size,
          fvi_tick,
          fvi_ask_price,
          fvi_ask_size,
          st[175:128],
          st[272],
          {st[305:274], st[207:176]}
      );
    items_sent++;
  endtask

  task automatic venue_pump();
    longint unsigned data, offered_cycle;
    byte unsigned keep;
    bit valid, last, user;
    int line, verdict, n_msgs, count, unknown_type, unknown_loc, snapshot;
    longint unsigned session, first;
    while (venue_seq.size() == 0) begin
      sfh_dpi_venue_line_beat(0, venue_cycle++, data, keep, valid, last, user);
      if (last)
        while (sfh_dpi_venue_offer_to_model(line, verdict, offered_cycle) != 0) begin
          if (verdict != 0) fail($sformatf("venue frame decodes with verdict %0d", verdict));
          sfh_dpi_frame_info(line, session, first, count, n_msgs, unknown_type, unknown_loc, snapshot);
          for (int i = 0; i < n_msgs; i++) begin
            longint unsigned seq;
            int action, symbol, price, size, tick, flags;
            void'(sfh_dpi_frame_msg(line, i, seq, action, symbol, price, size, tick, flags));
            if (action == 0) continue;
            venue_seq.push_back(seq);
            venue_action.push_back(action);
            venue_symbol.push_back(symbol);
            venue_price.push_back(price);
            venue_size.push_back(size);
            venue_tick.push_back(tick);
          end
        end
    end
  endtask

  task automatic issue_venue();
    fv_state_t st;
    rec_t e;
    int rec;
    int sym;
    venue_pump();
    sym = venue_symbol.pop_front();
    st = shadow[0][sym];
    e.sym = 12'(sym);
    e.kind = 4'(urand(4));
    e.hedge = 2'(urand(4));
    e.cycle = cycle;
    e.check_value = 1'b1;
    fvi_valid = 1'b1;
    fvi_op = 3'(OP_APPLY);
    fvi_sym = 12'(sym);
    fvi_rd_bank = 1'b0;
    fvi_wr_bank = 1'b0;
    fvi_kind = e.kind;
    fvi_hedge = e.hedge;
    fvi_ask_price = $urandom;
    fvi_ask_size = $urandom;
    fvi_seq = venue_seq.pop_front();
    fvi_action = 3'(venue_action.pop_front());
    fvi_price = venue_price.pop_front();
    fvi_size = venue_size.pop_front();
    fvi_tick = 64'(venue_tick.pop_front());
    ref_tick = fvi_tick;
    rec = tb_fv_apply(st, int'(fvi_action), fvi_seq, fvi_price, fvi_size, fvi_tick);
    shadow[0][sym] = st;
    e.seq = fvi_seq;
    e.value = st[175:128];
    if (rec != 0) expected.push_back(e);
    else suppressed++;
    items_sent++;
  endtask

  // exp table write: traffic runs dense around it, so the one empty slot is where the write lands
  bit exp_pending;
  bit exp_slot_due;
  int exp_slot_delay;
  int exp_wait;
  logic [1:0] exp_table_q;
  logic [9:0] exp_addr_q;
  logic [24:0] exp_data_q;

  function automatic logic [24:0] exp_value(int table_index, int entry);
    real v;
    v = 16777216.0 * $exp(-$itor(entry) * (2.0 ** (10 * table_index)) / (4.0 + $itor(urand(60))));
    return 25'($rtoi(v + 0.5));
  endfunction

  task automatic start_exp_write(int table_index, int entry, logic [24:0] data);
    exp_table_q = 2'(table_index);
    exp_addr_q = 10'(entry);
    exp_data_q = data;
    exp_wr_valid = 1'b1;
    exp_wr_table = exp_table_q;
    exp_wr_addr = exp_addr_q;
    exp_wr_data = exp_data_q;
    exp_pending = 1'b1;
    exp_slot_due = 1'b0;
    exp_wait = 0;
    exp_writes++;
  endtask

  task automatic config_test();
    test_name = "random";
    void'($value$plusargs("test=%s", test_name));
    n_items = 20000;
    void'($value$plusargs("items=%d", n_items));
    n_symbols = 8;
    idle_pct = 30;
    burst_pct = 30;
    snap_pct = 3;
    read_pct = 8;
    mark_pct = 4;
    stale_seq_pct = 5;
    flip_pct = 20;
    exp_pct = 0;
    big_dt_pct = 5;
    row_pct = 10;
  endtask

  function automatic void test_random();
  endfunction

  function automatic void test_burst();
    n_symbols = 2;
    idle_pct  = 5;
    burst_pct = 80;
  endfunction

  function automatic void test_flip();
    n_symbols = 4;
    idle_pct  = 10;
    read_pct  = 25;
    flip_pct  = 60;
  endfunction

  function automatic void test_snap();
    snap_pct = 25;
    read_pct = 15;
    idle_pct = 15;
  endfunction

  function automatic void test_exp();
    n_symbols = 4;
    idle_pct = 20;
    exp_pct = 2;
    big_dt_pct = 0;
  endfunction

  function automatic void test_venue();
    n_symbols = 4;
    idle_pct = 0;
    burst_pct = 0;
    snap_pct = 0;
    read_pct = 0;
    mark_pct = 0;
    stale_seq_pct = 0;
    flip_pct = 0;
    big_dt_pct = 0;
    row_pct = 0;
    venue_mode = 1'b1;
  endfunction

  function automatic void test_wide();
    n_symbols = 4096;
    idle_pct  = 20;
    read_pct  = 20;
  endfunction

  // one process per test, and the main process checks that a test claimed the name
  bit test_go = 1'b0;
  int unsigned tests_claimed = 0;

`define SFH_FV_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      tests_claimed++; \
      test_``name(); \
    end \
  end

  `SFH_FV_TEST(random)
  `SFH_FV_TEST(burst)
  `SFH_FV_TEST(flip)
  `SFH_FV_TEST(snap)
  `SFH_FV_TEST(exp)
  `SFH_FV_TEST(venue)
  `SFH_FV_TEST(wide)

  initial begin
    int unsigned dense;
    int sym;
    int last_sym;
    int op;
    bit rd_bank;
    bit wr_bank;
    int unsigned r;

    if (!$value$plusargs("seed=%d", seed)) begin
      $display("FAIL unit_fv: no +seed given");
      $finish;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    config_test();
    watchdog = '1;
    failed   = 1'b0;
    idle_inputs();
    exp_wr_valid = 1'b0;
    exp_wr_table = '0;
    exp_wr_addr  = '0;
    exp_wr_data  = '0;
    exp_pending  = 1'b0;
    sweep_active = 1'b0;
    sweep_addr   = '0;
    sfh_dpi_model_reset();
    tb_fv_model_reset();
    foreach (shadow[b, s]) begin
      shadow[b][s] = '0;
      fv_unknown[b][s] = 1'b0;
    end
    foreach (next_seq[s]) next_seq[s] = 64'(urand(4));
    foreach (last_tick[s]) last_tick[s] = {$urandom, $urandom};

    test_go = 1'b1;
    @(negedge clk);
    if (tests_claimed == 0) begin
      $display("FAIL unit_fv_%s: unknown test", test_name);
      $finish;
    end
    watchdog = 64'(SWEEP_CYCLES) + 64'(n_items) * 40 + 20000 + (venue_mode ? 300000 : 0);

    // reset and sweep, the first negedge was taken by the test claim
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    sweep_active = 1'b1;
    for (int a = 0; a < SWEEP_CYCLES; a++) begin
      sweep_addr = 12'(a);
      @(negedge clk);
    end
    sweep_active = 1'b0;
    sweep_addr   = '0;
    repeat (3) @(negedge clk);

    if (venue_mode) begin
      automatic int unsigned tau_ns = 100000000;
      void'($value$plusargs("tau_ns=%d", tau_ns));
      sfh_dpi_venue_init(seed, 4);
      if (sfh_dpi_venue_knob("tau_ns", 64'(tau_ns)) != 0 || sfh_dpi_venue_knob("line_b_enable", 0) != 0
          || sfh_dpi_venue_knob("loss_a_ppm", 0) != 0 || sfh_dpi_venue_knob("idle_ppm", 0) != 0
          || sfh_dpi_venue_knob("max_msgs", 32) != 0)
        fail("venue refuses a knob");
      sfh_dpi_venue_start();
      for (int i = 0; i < sfh_dpi_venue_apb_count(); i++) begin
        int unsigned addr, data;
        sfh_dpi_venue_apb_get(i, addr, data);
        if (addr < 32'h1000 || addr >= 32'h4000) model_apb_write(addr, data);
        else venue_exp[addr] = data;
      end
    end

    // exp entries the small tick deltas use and the last entry of each table, or every venue
    // entry; the last entries at 1.0 give a delta of 2^30 - 1 a decay factor of 1.0
    for (int t = 0; t < 3; t++)
    for (int k = 0; k < (venue_mode ? 1024 : t == 0 ? 17 : 3); k++) begin
      logic [24:0] v;
      int n;
      n = (!venue_mode && k == (t == 0 ? 16 : 2)) ? 1023 : k;
      v = n == 1023 && !venue_mode ? 25'h100_0000 : exp_value(t, n);
      if (venue_mode) begin
        automatic int unsigned addr = 32'h1000 * (t + 1) + 4 * n;
        if (!venue_exp.exists(addr)) fail($sformatf("venue exp write %0d/%0d not found", t, n));
        else v = 25'(venue_exp[addr]);
      end
      start_exp_write(t, n, v);
      exp_slot_due = 1'b0;
      // no traffic here, so the write may land in any cycle from the request on
      while (exp_pending) begin
        idle_inputs();
        @(negedge clk);
        if (host_slot_req === 1'b1) model_apb_write(32'h1000 * (t + 1) + 4 * n, 32'(v));
        if (exp_wr_done === 1'b1) begin
          exp_pending  = 1'b0;
          exp_wr_valid = 1'b0;
        end
        if (++exp_wait > 64) begin
          fail($sformatf("exp write %0d/%0d not done within 64 cycles", t, n));
          exp_pending = 1'b0;
        end
      end
    end

    // traffic
    dense = 0;
    last_sym = 0;
    while (items_sent < n_items && !failed) begin
      idle_inputs();

      if (exp_pending) begin
        if (host_slot_req === 1'b1 && !exp_slot_due) begin
          exp_slot_due   = 1'b1;
          exp_slot_delay = 1 + urand(7);
        end
      end else if (dense == 0 && exp_pct != 0 && urand(100) < exp_pct) begin
        dense = 24;
      end

      if (exp_pending && exp_slot_due && exp_slot_delay == 0) begin
        model_apb_write(32'h1000 * (32'(exp_table_q) + 1) + 4 * 32'(exp_addr_q), 32'(exp_data_q));
        exp_slot_due   = 1'b0;
        exp_slot_delay = -1;
      end else begin
        if (exp_slot_due) exp_slot_delay--;
        if (exp_pending || dense != 0 || urand(100) >= idle_pct) begin
          r = urand(100);
          sym = urand(100) < burst_pct ? last_sym : urand(n_symbols);
          op = r < snap_pct ? OP_SNAP : r < snap_pct + read_pct ? OP_READ : r < snap_pct + read_pct + mark_pct ? OP_MARK : OP_APPLY;
          rd_bank = urand(2) != 0;
          wr_bank = urand(100) < flip_pct ? !rd_bank : rd_bank;
          if (venue_mode) issue_venue();
          else issue(op, sym, rd_bank, wr_bank);
          last_sym = sym;
        end
      end

      if (dense != 0) begin
        dense--;
        if (dense == 0) begin
          int t;
          int n;
          t = urand(3);
          n = t == 0 ? urand(16) : urand(2);
          start_exp_write(t, n, exp_value(t, n));
        end
      end
      @(negedge clk);
      if (exp_pending) begin
        if (exp_wr_done === 1'b1) begin
          if (exp_slot_due)
            fail($sformatf("cycle %0d: exp_wr_done before the empty slot was given", cycle));
          exp_pending  = 1'b0;
          exp_wr_valid = 1'b0;
        end else if (++exp_wait > 64) begin
          fail($sformatf("cycle %0d: exp write not done within 64 cycles", cycle));
        end
      end
    end

    // drain
    idle_inputs();
    repeat (LATENCY_LIMIT + 8) @(negedge clk);
    if (!failed && expected.size() != 0)
      fail($sformatf("%0d records missing at the end", expected.size()));
    if (!failed && records_seen == 0) fail("no record seen");
    if (!failed && big_dt_pct != 0 && quiet_runs == 0) fail("no quiet spell issued");
    if (!failed && row_pct != 0 && row_items == 0) fail("no replayed row issued");
    if (!failed && test_name == "exp" && exp_writes < 30)
      fail($sformatf("only %0d exp writes under traffic", exp_writes));
    if (failed) $display("FAIL unit_fv_%s: seed %0d: %s", test_name, seed, fail_reason);
    else
      $display(
          "PASS unit_fv_%s (seed %0d, %0d items, %0d records, %0d suppressed, %0d exp writes, %0d quiet spells, %0d replayed rows, %0d far from the newest tick, %0d exact after 2^32 quiet ticks)",
          test_name,
          seed,
          items_sent,
          records_seen,
          suppressed,
          exp_writes,
          quiet_runs,
          row_items,
          ref_rows,
          quiet_rows
      );
    $finish;
  end


endmodule
