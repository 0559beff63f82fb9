module sfh_out_gate (
    clk,
    rst_n,
    rec_valid_s1,
    rec_kind_s1,
    rec_sym_s1,
    rec_value_s1,
    rec_hedge_s1,
    gap_active,
    walks_pending,
    cfg_hedge_en,
    sweep_active,
    sweep_addr,
    band_wr_valid,
    band_wr_sym,
    band_wr_data,
    band_wr_done,
    host_slot_req,
    clean_query_sym,
    clean_query_clean,
    m_hdg_tdata,
    m_hdg_tvalid,
    suppressed_evt,
    gate_room
);

  `include "sfh_params.vh"

  parameter integer ACCEPT_SLACK = 32;

  input wire clk;
  input wire rst_n;
  input wire rec_valid_s1;
  input wire [SFH_RK_W-1:0] rec_kind_s1;
  input wire [SFH_SYM_W-1:0] rec_sym_s1;
  input wire [SFH_FV_W-1:0] rec_value_s1;
  input wire [SFH_HEDGE_CODE_W-1:0] rec_hedge_s1;
  input wire gap_active;
  input wire walks_pending;
  input wire cfg_hedge_en;
  input wire sweep_active;
  input wire [SFH_SYM_W-1:0] sweep_addr;
  input wire band_wr_valid;
  input wire [SFH_SYM_W-1:0] band_wr_sym;
  input wire [SFH_BAND_W-1:0] band_wr_data;
  output wire band_wr_done;
  output reg host_slot_req;
  output wire [SFH_SYM_W-1:0] clean_query_sym;
  input wire clean_query_clean;
  output reg [SFH_HEDGE_W-1:0] m_hdg_tdata;
  output reg m_hdg_tvalid;
  output reg suppressed_evt;
  output wire gate_room;

  // hedge classes from the fair-value pipeline
  localparam [1:0] HEDGE_NONE = 2'd0;
  localparam [1:0] HEDGE_NOW = 2'd1;
  localparam [1:0] HEDGE_HOLD = 2'd2;
  localparam [1:0] HEDGE_SUPPRESS = 2'd3;

  // gate operations
  localparam integer OP_W = 3;
  localparam [2:0] OP_NOP = 3'd0;
  localparam [2:0] OP_LAST = 3'd1;
  localparam [2:0] OP_EVAL = 3'd2;
  localparam [2:0] OP_SUPP = 3'd3;
  localparam [2:0] OP_BAND = 3'd4;
  localparam [2:0] OP_VERDICT = 3'd5;
  localparam [2:0] OP_PENDING = 3'd6;

  // decision queue entry
  localparam integer DQ_VALUE_LSB = 0;
  localparam integer DQ_SYM_LSB = DQ_VALUE_LSB + SFH_FV_W;
  localparam integer DQ_OP_LSB = DQ_SYM_LSB + SFH_SYM_W;
  localparam integer DQ_HELD_BIT = DQ_OP_LSB + OP_W;
  localparam integer DQ_TRIGGER_BIT = DQ_HELD_BIT + 1;
  localparam integer DQ_W = DQ_TRIGGER_BIT + 1;
  localparam integer DQ_DEPTH = 1024;
  localparam integer DQ_ADDR_W = 10;

  // verdict outcomes waiting for their held decisions
  localparam integer OUTCOME_DEPTH = 64;
  localparam integer OUTCOME_ADDR_W = 6;

  // hysteresis entry, one per symbol
  localparam integer BAND_W = 32;
  localparam integer HY_LAST_LSB = 0;
  localparam integer HY_REF_LSB = HY_LAST_LSB + SFH_FV_W;
  localparam integer HY_REF_VALID_BIT = HY_REF_LSB + SFH_FV_W;
  localparam integer HY_BAND_LSB = HY_REF_VALID_BIT + 1;
  localparam integer HY_W = HY_BAND_LSB + BAND_W;

  // walk opens this many cycles after gap_active falls
  localparam integer SETTLE_CYCLES = 32;
  localparam integer SETTLE_W = 6;

  localparam integer DIFF_W = SFH_FV_W + 2;

  // record classification
  wire kind_message = (rec_kind_s1 <= SFH_RK_MSG_REPLAY);
  wire kind_value = kind_message || (rec_kind_s1 == SFH_RK_CORRECTION) ||
      (rec_kind_s1 == SFH_RK_SYM_COMMIT) || (rec_kind_s1 == SFH_RK_RESTORE);
  wire kind_trigger = (rec_kind_s1 == SFH_RK_COMMIT) || (rec_kind_s1 == SFH_RK_SYM_COMMIT) ||
      (rec_kind_s1 == SFH_RK_RESTORE);
  wire kind_verdict = (rec_kind_s1 == SFH_RK_VERDICT);

  reg [OP_W-1:0] rec_op;
  always @(*) begin
    rec_op = OP_NOP;
    if (kind_value) begin
      case (rec_hedge_s1)
        HEDGE_NOW:      rec_op = OP_EVAL;
        HEDGE_HOLD:     rec_op = OP_EVAL;
        HEDGE_SUPPRESS: rec_op = OP_SUPP;
        HEDGE_NONE:     rec_op = OP_LAST;
        default:        rec_op = OP_LAST;
      endcase
    end else if (kind_verdict) begin
      rec_op = OP_VERDICT;
    end
  end

  // a provisional record waits for its verdict whatever its class
  wire rec_held = kind_value &&
      ((rec_hedge_s1 == HEDGE_HOLD) || (rec_kind_s1 == SFH_RK_MSG_PROVISIONAL));
  wire rec_enqueue = rec_valid_s1 && (kind_value || kind_verdict || kind_trigger);
  wire [DQ_W-1:0] rec_entry = {kind_trigger, rec_held, rec_op, rec_sym_s1, rec_value_s1};

  // band writes take the queue slot that sfh_spc leaves empty
  reg band_req_sent_q;
  wire band_insert = band_wr_valid && band_req_sent_q && !rec_enqueue;
  wire [DQ_W-1:0] band_entry = {
    1'b0, 1'b0, OP_BAND, band_wr_sym, {(SFH_FV_W - BAND_W) {1'b0}}, band_wr_data
  };

  assign band_wr_done = band_insert;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_req_sent_q <= 1'b0;
      host_slot_req   <= 1'b0;
    end else begin
      host_slot_req <= band_wr_valid && !band_req_sent_q && !host_slot_req;
      if (host_slot_req) begin
        band_req_sent_q <= 1'b1;
      end else if (band_insert) begin
        band_req_sent_q <= 1'b0;
      end
    end
  end

  // decision queue
  wire [     DQ_W-1:0] dq_head;
  wire                 dq_head_valid;
  wire [DQ_ADDR_W+1:0] dq_count;
  wire                 dq_pop;

  sfh_out_queue #(
      .WIDTH (DQ_W),
      .DEPTH (DQ_DEPTH),
      .ADDR_W(DQ_ADDR_W)
  ) u_decision_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rec_enqueue || band_insert),
      .push_data (rec_enqueue ? rec_entry : band_entry),
      .pop       (dq_pop),
      .head      (dq_head),
      .head_valid(dq_head_valid),
      .count     (dq_count)
  );

  wire                    outcome_head;
  wire                    outcome_empty;
  wire [OUTCOME_ADDR_W:0] outcome_count;
  wire                    outcome_pop;
  wire                    outcome_full;

  // the full flag is watched by the bound checker only
  wire                    unused_outcome_full = &{1'b0, outcome_full};

  sfh_fifo #(
      .WIDTH (1),
      .DEPTH (OUTCOME_DEPTH),
      .ADDR_W(OUTCOME_ADDR_W)
  ) u_outcome (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rec_valid_s1 && kind_verdict),
      .push_data(rec_value_s1[SFH_FV_W-1]),
      .pop      (outcome_pop),
      .head     (outcome_head),
      .empty    (outcome_empty),
      .full     (outcome_full),
      .count    (outcome_count)
  );

  localparam integer DQ_LIMIT_INT = DQ_DEPTH - ACCEPT_SLACK;
  localparam integer OUTCOME_LIMIT_INT = OUTCOME_DEPTH - ACCEPT_SLACK;
  localparam [DQ_ADDR_W+1:0] DQ_LIMIT = DQ_LIMIT_INT[DQ_ADDR_W+1:0];
  localparam [OUTCOME_ADDR_W:0] OUTCOME_LIMIT = OUTCOME_LIMIT_INT[OUTCOME_ADDR_W:0];

  assign gate_room = (dq_count < DQ_LIMIT) && (outcome_count < OUTCOME_LIMIT);

  // settle after a gap
  reg [SETTLE_W-1:0] gap_low_count_q;
  wire walk_open = (gap_low_count_q == SETTLE_CYCLES[SETTLE_W-1:0]);
  wire settle_refresh = !gap_active && (gap_low_count_q == SETTLE_CYCLES[SETTLE_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_low_count_q <= {SETTLE_W{1'b0}};
    end else if (gap_active) begin
      gap_low_count_q <= {SETTLE_W{1'b0}};
    end else if (!walk_open) begin
      gap_low_count_q <= gap_low_count_q + 1'b1;
    end
  end

  // head of the decision queue
  wire [SFH_FV_W-1:0] head_value = dq_head[DQ_VALUE_LSB+:SFH_FV_W];
  wire [SFH_SYM_W-1:0] head_sym = dq_head[DQ_SYM_LSB+:SFH_SYM_W];
  wire [OP_W-1:0] head_op = dq_head[DQ_OP_LSB+:OP_W];
  wire head_held = dq_head[DQ_HELD_BIT];
  wire head_trigger = dq_head[DQ_TRIGGER_BIT];
  wire head_blocked = head_held && outcome_empty;
  wire head_ready = dq_head_valid && !head_blocked;

  // pending walk
  reg g1_valid;
  reg [OP_W-1:0] g1_op;
  reg [SFH_SYM_W-1:0] g1_sym;
  reg [SFH_FV_W-1:0] g1_value;
  reg g1_trigger;
  reg g2_valid;
  reg [OP_W-1:0] g2_op;
  reg [SFH_SYM_W-1:0] g2_sym;
  reg [SFH_FV_W-1:0] g2_value;
  reg g2_trigger;
  reg [HY_W-1:0] g2_entry;

  wire walk_valid_s1;
  wire [SFH_SYM_W-1:0] walk_sym_s1;
  wire scan_refresh;
  reg walk_valid_s2;
  reg [SFH_SYM_W-1:0] walk_sym_s2;
  wire g2_pending;
  wire pending_set;
  wire pending_clear;

  sfh_out_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .set_valid        (pending_set),
      .set_sym          (g2_sym),
      .clear_valid      (pending_clear),
      .clear_sym        (g2_sym),
      .refresh          ((g2_valid && g2_trigger) || settle_refresh || scan_refresh),
      .walk_enable      (walk_open && cfg_hedge_en && !sweep_active),
      .gate_idle        (!head_ready),
      .pick_valid_s1    (walk_valid_s1),
      .pick_sym_s1      (walk_sym_s1),
      .lookup_sym       (g1_sym),
      .lookup_pending_s1(g2_pending)
  );

  assign clean_query_sym = walk_sym_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s2 <= 1'b0;
      walk_sym_s2   <= {SFH_SYM_W{1'b0}};
    end else begin
      walk_valid_s2 <= walk_valid_s1;
      walk_sym_s2   <= walk_sym_s1;
    end
  end

  // A symbol that turns clean at the end of a scan makes no record, so the pending bits are walked
  // again when the scan ends. A suppressed decision of the scan can reach the gate after that end,
  // so a decision suppressed with no scan running and no gap active walks them again as well.
  reg scan_busy_q;
  reg late_suppress_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_busy_q <= 1'b0;
      late_suppress_q <= 1'b0;
    end else begin
      scan_busy_q <= walks_pending;
      late_suppress_q <= pending_set && !walks_pending && !gap_active;
    end
  end

  assign scan_refresh = (scan_busy_q && !walks_pending) || late_suppress_q;

  // g0 issue, the walk first because its pick came from an idle cycle
  wire walk_issue = walk_valid_s2 && clean_query_clean && cfg_hedge_en && walk_open;
  wire drain_issue = head_ready && !walk_issue;
  wire g0_valid = walk_issue || drain_issue;
  wire [SFH_SYM_W-1:0] g0_sym = walk_issue ? walk_sym_s2 : head_sym;
  reg [OP_W-1:0] g0_op;

  always @(*) begin
    if (walk_issue) begin
      g0_op = OP_PENDING;
    end else if (head_held && !outcome_head) begin
      g0_op = OP_NOP;
    end else begin
      g0_op = head_op;
    end
  end

  assign dq_pop      = drain_issue;
  assign outcome_pop = drain_issue && (head_op == OP_VERDICT);

  wire [HY_W-1:0] ram_rdata;
  reg ram_we;
  reg [SFH_SYM_W-1:0] ram_waddr;
  reg [HY_W-1:0] ram_wdata;

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (HY_W),
      .ADDR_W(SFH_SYM_W)
  ) u_hysteresis (
      .clk  (clk),
      .re   (g0_valid),
      .raddr(g0_sym),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // g1 read data, forwarded from the write of the op one ahead

  reg wr_valid_q;
  reg [SFH_SYM_W-1:0] wr_sym_q;
  reg [HY_W-1:0] wr_entry_q;

  wire g1_forward = wr_valid_q && (wr_sym_q == g1_sym);
  wire g2_forward = wr_valid_q && (wr_sym_q == g2_sym);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
    end else begin
      g1_valid <= g0_valid;
      g2_valid <= g1_valid;
    end
  end

  always @(posedge clk) begin
    g1_op      <= g0_op;
    g1_sym     <= g0_sym;
    g1_value   <= head_value;
    g1_trigger <= drain_issue && head_trigger;
    g2_op      <= g1_op;
    g2_sym     <= g1_sym;
    g2_value   <= g1_value;
    g2_trigger <= g1_trigger;
    g2_entry   <= g1_forward ? wr_entry_q : ram_rdata;
  end

  // g2 decision
  wire [HY_W-1:0] entry = g2_forward ? wr_entry_q : g2_entry;
  wire [SFH_FV_W-1:0] entry_last = entry[HY_LAST_LSB+:SFH_FV_W];
  wire [SFH_FV_W-1:0] entry_ref = entry[HY_REF_LSB+:SFH_FV_W];
  wire entry_ref_valid = entry[HY_REF_VALID_BIT];
  wire [BAND_W-1:0] entry_band = entry[HY_BAND_LSB+:BAND_W];

  wire op_pending = g2_valid && (g2_op == OP_PENDING) && g2_pending;
  wire op_eval = g2_valid && (g2_op == OP_EVAL);
  wire op_supp = g2_valid && (g2_op == OP_SUPP);
  wire op_band = g2_valid && (g2_op == OP_BAND);
  wire op_new_last = g2_valid && ((g2_op == OP_LAST) || (g2_op == OP_EVAL) || (g2_op == OP_SUPP));
  wire op_ram = g2_valid && (g2_op != OP_NOP) && (g2_op != OP_VERDICT);

  wire [SFH_FV_W-1:0] fv = (g2_op == OP_PENDING) ? entry_last : g2_value;

  // fire when fv - ref - band - 1 or ref - fv - band - 1 is not negative
  wire [DIFF_W-1:0] band_ext = {{(DIFF_W - BAND_W) {1'b0}}, entry_band};
  wire [DIFF_W-1:0] rise = {2'b00, fv} - {2'b00, entry_ref} - band_ext - 1'b1;
  wire [DIFF_W-1:0] fall = {2'b00, entry_ref} - {2'b00, fv} - band_ext - 1'b1;
  wire outside_up = !rise[DIFF_W-1];
  wire outside_down = !fall[DIFF_W-1];

  wire considered = (op_eval || op_pending) && cfg_hedge_en;
  wire evaluate = considered && !gap_active;
  wire take_ref = evaluate && !entry_ref_valid;
  wire fire = evaluate && entry_ref_valid && (outside_up || outside_down);
  wire suppress = cfg_hedge_en && (op_supp || (op_eval && gap_active));

  assign pending_set   = suppress;
  assign pending_clear = evaluate;

  reg [HY_W-1:0] new_entry;
  always @(*) begin
    new_entry = entry;
    if (op_new_last) begin
      new_entry[HY_LAST_LSB+:SFH_FV_W] = g2_value;
    end
    if (take_ref || fire) begin
      new_entry[HY_REF_LSB+:SFH_FV_W] = fv;
      new_entry[HY_REF_VALID_BIT]     = 1'b1;
    end
    if (op_band) begin
      new_entry[HY_BAND_LSB+:BAND_W] = g2_value[BAND_W-1:0];
    end
  end

  // the sweep owns the write port while it runs
  always @(*) begin
    if (sweep_active) begin
      ram_we    = 1'b1;
      ram_waddr = sweep_addr;
      ram_wdata = {HY_W{1'b0}};
    end else begin
      ram_we    = op_ram;
      ram_waddr = g2_sym;
      ram_wdata = new_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= op_ram && !sweep_active;
    end
  end

  always @(posedge clk) begin
    wr_sym_q   <= g2_sym;
    wr_entry_q <= new_entry;
  end

  // hedge output
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_hdg_tvalid   <= 1'b0;
      m_hdg_tdata    <= {SFH_HEDGE_W{1'b0}};
      suppressed_evt <= 1'b0;
    end else begin
      m_hdg_tvalid   <= fire;
      suppressed_evt <= suppress;
      if (fire) begin
        m_hdg_tdata <= {{(SFH_HEDGE_W - SFH_HDG_UP_BIT - 1) {1'b0}}, outside_up, g2_sym, fv};
      end
    end
  end

endmodule
