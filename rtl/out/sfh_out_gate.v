module sfh_out_gate (
    clk,
    rst_n,
    rec_valid_s1,
    rec_kind_s1,
    rec_sym_s1,
    rec_seq_s1,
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
    fvi_valid,
    fvi_kind,
    fvi_sym,
    m_hdg_tdata,
    m_hdg_tvalid,
    suppressed_evt,
    gate_room
);

  `include "sfh_params.vh"

  parameter integer ACCEPT_SLACK = 32;

  // cycles from an item leaving sfh_spc to its record entering the decision queue
  parameter integer ISSUE_TO_QUEUE = 19;

  input wire clk;
  input wire rst_n;
  input wire rec_valid_s1;
  input wire [SFH_RK_W-1:0] rec_kind_s1;
  input wire [SFH_SYM_W-1:0] rec_sym_s1;
  input wire [SFH_SEQ_W-1:0] rec_seq_s1;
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
  input wire fvi_valid;
  input wire [SFH_RK_W-1:0] fvi_kind;
  input wire [SFH_SYM_W-1:0] fvi_sym;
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
  localparam [2:0] OP_COMMIT = 3'd7;

  localparam integer TAG_W = 16;

  // decision queue entry
  localparam integer DQ_VALUE_LSB = 0;
  localparam integer DQ_SYM_LSB = DQ_VALUE_LSB + SFH_FV_W;
  localparam integer DQ_OP_LSB = DQ_SYM_LSB + SFH_SYM_W;
  localparam integer DQ_HELD_BIT = DQ_OP_LSB + OP_W;
  localparam integer DQ_TRIGGER_BIT = DQ_HELD_BIT + 1;
  localparam integer DQ_SPEC_BIT = DQ_TRIGGER_BIT + 1;
  localparam integer DQ_RESET_BIT = DQ_SPEC_BIT + 1;
  localparam integer DQ_TAG_LSB = DQ_RESET_BIT + 1;
  localparam integer DQ_W = DQ_TAG_LSB + TAG_W;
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
  localparam integer HY_TAG_LSB = HY_BAND_LSB + BAND_W;
  localparam integer HY_W = HY_TAG_LSB + TAG_W;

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
  wire unused_seq_high = &{1'b0, rec_seq_s1[SFH_SEQ_W-1:TAG_W]};
  wire kind_spec = (rec_kind_s1 == SFH_RK_MSG_SPECULATIVE);
  wire kind_reset = (rec_kind_s1 == SFH_RK_RESTORE) || (rec_kind_s1 == SFH_RK_CORRECTION);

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
    end else if (rec_kind_s1 == SFH_RK_COMMIT) begin
      rec_op = OP_COMMIT;
    end
  end

  // a provisional record waits for its verdict whatever its class
  wire rec_held = kind_value &&
      ((rec_hedge_s1 == HEDGE_HOLD) || (rec_kind_s1 == SFH_RK_MSG_PROVISIONAL));
  wire rec_enqueue = rec_valid_s1 && (kind_value || kind_verdict || kind_trigger);
  wire [DQ_W-1:0] rec_entry = {
    rec_seq_s1[TAG_W-1:0],
    kind_reset,
    kind_spec,
    kind_trigger,
    rec_held,
    rec_op,
    rec_sym_s1,
    rec_value_s1
  };

  // band writes take the queue slot that sfh_spc leaves empty
  reg band_req_sent_q;
  wire band_insert = band_wr_valid && band_req_sent_q && !rec_enqueue;
  wire [DQ_W-1:0] band_entry = {
    {TAG_W{1'b0}}, 4'b0000, OP_BAND, band_wr_sym, {(SFH_FV_W - BAND_W) {1'b0}}, band_wr_data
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
  wire head_spec = dq_head[DQ_SPEC_BIT];
  wire head_reset = dq_head[DQ_RESET_BIT];
  wire [TAG_W-1:0] head_tag = dq_head[DQ_TAG_LSB+:TAG_W];

  wire head_blocked = head_held && outcome_empty;
  wire head_ready = dq_head_valid && !head_blocked;

  // A pending decision waits until every record of its symbol that sfh_spc issued before the
  // clean query has left the decision queue. Items still in the fair-value pipeline are matched
  // by symbol, and queued records by the push count of the symbol's newest one.
  localparam integer STAMP_W = 16;
  localparam integer FLIGHT_DEPTH = ISSUE_TO_QUEUE - 1;
  localparam [STAMP_W-1:0] COUNT_ONE = {{(STAMP_W - 1) {1'b0}}, 1'b1};

  wire dq_push = rec_enqueue || band_insert;
  wire stamp_push = rec_valid_s1 && kind_value;
  reg [STAMP_W-1:0] push_count_q;
  reg [STAMP_W-1:0] pop_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_count_q <= {STAMP_W{1'b0}};
      pop_count_q  <= {STAMP_W{1'b0}};
    end else begin
      if (dq_push) begin
        push_count_q <= push_count_q + COUNT_ONE;
      end
      if (dq_pop) begin
        pop_count_q <= pop_count_q + COUNT_ONE;
      end
    end
  end

  wire item_sym = fvi_valid && ((fvi_kind <= SFH_RK_MSG_REPLAY) ||
      (fvi_kind == SFH_RK_CORRECTION) || (fvi_kind == SFH_RK_SYM_COMMIT) ||
      (fvi_kind == SFH_RK_RESTORE));
  reg [FLIGHT_DEPTH-1:0] flight_valid_q;
  reg [FLIGHT_DEPTH*SFH_SYM_W-1:0] flight_sym_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= {FLIGHT_DEPTH{1'b0}};
      flight_sym_q   <= {(FLIGHT_DEPTH * SFH_SYM_W) {1'b0}};
    end else begin
      flight_valid_q <= {flight_valid_q[FLIGHT_DEPTH-2:0], item_sym};
      flight_sym_q   <= {flight_sym_q[(FLIGHT_DEPTH-1)*SFH_SYM_W-1:0], fvi_sym};
    end
  end

  // pending walk
  reg g1_valid;
  reg [OP_W-1:0] g1_op;
  reg [SFH_SYM_W-1:0] g1_sym;
  reg [SFH_FV_W-1:0] g1_value;
  reg g1_trigger;
  reg g1_spec;
  reg g1_reset;
  reg [TAG_W-1:0] g1_tag;
  reg g2_valid;
  reg [OP_W-1:0] g2_op;
  reg [SFH_SYM_W-1:0] g2_sym;
  reg [SFH_FV_W-1:0] g2_value;
  reg g2_trigger;
  reg g2_spec;
  reg g2_reset;
  reg [TAG_W-1:0] g2_tag;
  reg g2_tag_valid;
  reg [HY_W-1:0] g2_entry;

  wire walk_valid_s1;
  wire [SFH_SYM_W-1:0] walk_sym_s1;
  wire scan_refresh;
  reg walk_valid_s2;
  reg [SFH_SYM_W-1:0] walk_sym_s2;
  wire walk_retry;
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
      .retry_valid      (walk_retry),
      .retry_sym        (walk_sym_s2),
      .refresh          ((g2_valid && g2_trigger) || settle_refresh || scan_refresh),
      .walk_enable      (walk_open && cfg_hedge_en && !sweep_active),
      .gate_idle        (!head_ready),
      .pick_valid_s1    (walk_valid_s1),
      .pick_sym_s1      (walk_sym_s1),
      .lookup_sym       (g1_sym),
      .lookup_pending_s1(g2_pending)
  );

  assign clean_query_sym = walk_sym_s1;

  // W1 covers the items issued up to the query, in flight, being pushed or already queued
  reg flight_hit;
  integer stage;
  always @(*) begin
    flight_hit = (item_sym && (fvi_sym == walk_sym_s1)) ||
        (stamp_push && (rec_sym_s1 == walk_sym_s1));
    for (stage = 0; stage < FLIGHT_DEPTH; stage = stage + 1) begin
      if (flight_valid_q[stage] && (flight_sym_q[stage*SFH_SYM_W+:SFH_SYM_W] == walk_sym_s1)) begin
        flight_hit = 1'b1;
      end
    end
  end

  wire [STAMP_W-1:0] stamp_s2;

  sfh_ram_1r1w #(
      .DEPTH (SFH_NUM_SYMBOLS),
      .WIDTH (STAMP_W),
      .ADDR_W(SFH_SYM_W)
  ) u_stamp (
      .clk  (clk),
      .re   (walk_valid_s1),
      .raddr(walk_sym_s1),
      .rdata(stamp_s2),
      .we   (sweep_active || stamp_push),
      .waddr(sweep_active ? sweep_addr : rec_sym_s1),
      .wdata(sweep_active ? {STAMP_W{1'b0}} : push_count_q)
  );

  // the symbol's newest record is queued while its push count lies between the pop and push counts
  wire [STAMP_W-1:0] stamp_ahead = stamp_s2 - pop_count_q;
  wire [STAMP_W-1:0] queue_fill = push_count_q - pop_count_q;
  wire walk_queued = stamp_ahead < queue_fill;
  reg walk_flight_s2;
  wire walk_waits = walk_flight_s2 || walk_queued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s2 <= 1'b0;
      walk_sym_s2 <= {SFH_SYM_W{1'b0}};
      walk_flight_s2 <= 1'b0;
    end else begin
      walk_valid_s2 <= walk_valid_s1;
      walk_sym_s2 <= walk_sym_s1;
      walk_flight_s2 <= flight_hit;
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
  wire walk_clean = walk_valid_s2 && clean_query_clean && cfg_hedge_en && walk_open;
  wire walk_issue = walk_clean && !walk_waits;
  assign walk_retry = walk_clean && walk_waits;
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
    g1_spec    <= head_spec;
    g1_reset   <= head_reset;
    g1_tag     <= head_tag;
    g2_op      <= g1_op;
    g2_sym     <= g1_sym;
    g2_value   <= g1_value;
    g2_trigger <= g1_trigger;
    g2_spec    <= g1_spec;
    g2_reset   <= g1_reset;
    g2_tag     <= g1_tag;
    g2_entry   <= g1_forward ? wr_entry_q : ram_rdata;
  end

  // A symbol's records leave out of sequence order only from its first SPECULATIVE record until
  // the next COMMIT record, so the tag is compared only in that time. The flag is held in flops
  // because the COMMIT record clears it for every symbol at once.
  reg [SFH_NUM_SYMBOLS-1:0] tag_valid_q;
  wire tag_write;
  wire tag_write_valid;
  wire tag_clear_all = g2_valid && (g2_op == OP_COMMIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= {SFH_NUM_SYMBOLS{1'b0}};
    end else if (tag_clear_all) begin
      tag_valid_q <= {SFH_NUM_SYMBOLS{1'b0}};
    end else if (tag_write) begin
      tag_valid_q[g2_sym] <= tag_write_valid;
    end
  end

  always @(posedge clk) begin
    if (tag_clear_all) begin
      g2_tag_valid <= 1'b0;
    end else if (tag_write && (g2_sym == g1_sym)) begin
      g2_tag_valid <= tag_write_valid;
    end else begin
      g2_tag_valid <= tag_valid_q[g1_sym];
    end
  end

  // g2 decision
  wire [HY_W-1:0] entry = g2_forward ? wr_entry_q : g2_entry;
  wire [SFH_FV_W-1:0] entry_last = entry[HY_LAST_LSB+:SFH_FV_W];
  wire [SFH_FV_W-1:0] entry_ref = entry[HY_REF_LSB+:SFH_FV_W];
  wire entry_ref_valid = entry[HY_REF_VALID_BIT];
  wire [BAND_W-1:0] entry_band = entry[HY_BAND_LSB+:BAND_W];
  wire [TAG_W-1:0] entry_tag = entry[HY_TAG_LSB+:TAG_W];

  wire op_pending = g2_valid && (g2_op == OP_PENDING) && g2_pending;
  wire op_eval = g2_valid && (g2_op == OP_EVAL);
  wire op_supp = g2_valid && (g2_op == OP_SUPP);
  wire op_band = g2_valid && (g2_op == OP_BAND);
  wire op_value = g2_valid && ((g2_op == OP_LAST) || (g2_op == OP_EVAL) || (g2_op == OP_SUPP));
  wire op_ram = g2_valid && (g2_op != OP_NOP) && (g2_op != OP_VERDICT) && (g2_op != OP_COMMIT);

  // sequence numbers compared as serial numbers
  wire [TAG_W-1:0] tag_ahead = g2_tag - entry_tag;
  wire op_new_last = op_value && (g2_reset || !g2_tag_valid || !tag_ahead[TAG_W-1]);

  assign tag_write = op_new_last;
  assign tag_write_valid = g2_spec || (g2_tag_valid && !g2_reset);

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
      new_entry[HY_TAG_LSB+:TAG_W]     = g2_tag;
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
