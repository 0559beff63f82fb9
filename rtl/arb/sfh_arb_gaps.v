module sfh_arb_gaps (
    input wire clk,
    input wire rst_n,

    input wire [15:0] cfg_bwait,
    input wire [23:0] cfg_req_timeout,
    input wire [ 3:0] cfg_retry_limit,
    input wire [63:0] session,
    input wire [63:0] expected,

    input wire        open_held,
    input wire [63:0] open_end,
    input wire        held_close,
    input wire        expire,
    input wire        fill_apply,
    input wire [ 3:0] fill_mask,
    input wire [ 3:0] fill_front,
    input wire [ 3:0] fill_back,
    input wire [63:0] fill_first,
    input wire [63:0] fill_fend,
    input wire        kill_oldest,
    input wire        kill_all,
    input wire [ 3:0] freeze,

    input  wire        report_take,
    output wire        report_valid,
    output wire [ 1:0] report_id,
    output wire [ 1:0] report_state,
    output wire [63:0] report_first,
    output wire [15:0] report_count,

    output wire [  7:0] gap_state,
    output wire [255:0] gap_first,
    output wire [255:0] gap_end,
    output wire [255:0] gap_lim,
    output wire [  7:0] gap_rank,
    output wire         real_open,
    output wire         held_open,
    output wire [ 63:0] held_end,
    output wire         held_expired,
    output wire         free_avail,
    output wire [  2:0] open_count,

    output wire [159:0] m_gap_tdata,
    output wire         m_gap_tvalid,
    input  wire         m_gap_tready,

    input  wire         lost_push_ext,
    input  wire [ 63:0] lost_ext_first,
    input  wire [ 63:0] lost_ext_last,
    output wire [255:0] lost_first,
    output wire [255:0] lost_last,
    output wire [  3:0] lost_valid,

    output wire changed,
    output wire evt_requests,
    output wire evt_retries,
    output wire evt_lost
);

  `include "sfh_params.vh"

  localparam integer N = SFH_NUM_GAPS;
  localparam integer TIMER_W = 24;
  localparam integer TRIES_W = 4;
  localparam [SFH_SEQ_W-1:0] WINDOW = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_REPLAY_DEPTH};
  localparam [SFH_SEQ_W-1:0] ONE = 1;

  reg [SFH_GAP_STATE_W-1:0] state_q[0:N-1];
  reg [SFH_SEQ_W-1:0] first_q[0:N-1];
  reg [SFH_SEQ_W-1:0] end_q[0:N-1];
  reg [SFH_SEQ_W-1:0] lim_q[0:N-1];
  reg [N-1:0] report_q;
  reg [N-1:0] child_q;
  reg [N-1:0] req_pend_q;
  reg [N-1:0] offered_q;
  reg [N-1:0] run_q;
  reg [TRIES_W-1:0] tries_q[0:N-1];
  reg [TIMER_W-1:0] timer_q[0:N-1];
  reg [N-1:0] below_q[0:N-1];
  reg [15:0] bwait_q;

  reg [SFH_GAPREQ_W-1:0] req_data_q;
  reg req_valid_q;

  reg [SFH_SEQ_W-1:0] lost_first_q[0:SFH_NUM_LOST_KEPT-1];
  reg [SFH_SEQ_W-1:0] lost_last_q[0:SFH_NUM_LOST_KEPT-1];
  reg [SFH_NUM_LOST_KEPT-1:0] lost_valid_q;

  integer g;
  integer j;

  // entry classes
  reg [N-1:0] is_real;
  reg [N-1:0] is_held;
  reg [N-1:0] is_free;
  reg [N-1:0] is_oldest;
  reg [1:0] rank[0:N-1];
  reg [1:0] held_id;
  reg [1:0] free_id;
  reg free_any;
  reg [1:0] rep_id;
  reg rep_any;
  reg [1:0] offer_id;
  reg offer_any;
  reg [2:0] open_n;

  always @(*) begin
    held_id = 2'd0;
    free_id = 2'd0;
    free_any = 1'b0;
    rep_id = 2'd0;
    rep_any = 1'b0;
    offer_id = 2'd0;
    offer_any = 1'b0;
    open_n = 3'd0;
    for (g = N - 1; g >= 0; g = g - 1) begin
      is_real[g] = state_q[g] == SFH_GAP_REAL;
      is_held[g] = state_q[g] == SFH_GAP_HELD;
      is_free[g] = (state_q[g] == SFH_GAP_FREE) && !report_q[g];
      if (is_held[g]) begin
        held_id = g[1:0];
      end
      if (is_free[g]) begin
        free_id  = g[1:0];
        free_any = 1'b1;
      end
      if (is_real[g] && req_pend_q[g]) begin
        offer_id  = g[1:0];
        offer_any = 1'b1;
      end
    end
    // the new upper entry of a split is reported after its parent
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (report_q[g] && child_q[g]) begin
        rep_id  = g[1:0];
        rep_any = 1'b1;
      end
    end
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (report_q[g] && !child_q[g]) begin
        rep_id  = g[1:0];
        rep_any = 1'b1;
      end
    end
    for (g = 0; g < N; g = g + 1) begin
      rank[g] = 2'd0;
      is_oldest[g] = is_real[g];
      for (j = 0; j < N; j = j + 1) begin
        if (j != g && is_real[j] && below_q[j][g]) begin
          rank[g] = rank[g] + 2'd1;
          is_oldest[g] = 1'b0;
        end
      end
      open_n = open_n + {2'd0, is_real[g] | is_held[g]};
    end
  end

  // timeouts, one action per entry per cycle
  reg [N-1:0] expired;
  reg [N-1:0] retry;
  reg [N-1:0] timeout_lost;
  reg [N-1:0] kill;
  reg [N-1:0] split_src;

  always @(*) begin
    for (g = 0; g < N; g = g + 1) begin
      expired[g] = is_real[g] && run_q[g] && (timer_q[g] == {TIMER_W{1'b0}}) && !freeze[g];
      retry[g] = expired[g] && (tries_q[g] < cfg_retry_limit);
      timeout_lost[g] = expired[g] && !retry[g];
      kill[g] = is_real[g] && (timeout_lost[g] || kill_all || (kill_oldest && is_oldest[g]));
      split_src[g] = fill_apply && fill_mask[g] && !fill_front[g] && !fill_back[g];
    end
  end

  wire req_accept = req_valid_q && m_gap_tready;
  wire req_load = !req_valid_q && offer_any;
  wire report_lost = report_take && (state_q[rep_id] == SFH_GAP_LOST);

  // split target, the lowest free entry
  wire split_any = |split_src;
  reg [1:0] split_parent;

  always @(*) begin
    split_parent = 2'd0;
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (split_src[g]) begin
        split_parent = g[1:0];
      end
    end
  end

  // entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < N; g = g + 1) begin
        state_q[g] <= SFH_GAP_FREE;
        first_q[g] <= {SFH_SEQ_W{1'b0}};
        end_q[g] <= {SFH_SEQ_W{1'b0}};
        report_q[g] <= 1'b0;
        child_q[g] <= 1'b0;
        req_pend_q[g] <= 1'b0;
        offered_q[g] <= 1'b0;
        run_q[g] <= 1'b0;
        tries_q[g] <= {TRIES_W{1'b0}};
        timer_q[g] <= {TIMER_W{1'b0}};
        for (j = 0; j < N; j = j + 1) begin
          below_q[g][j] <= 1'b0;
        end
      end
      bwait_q <= 16'd0;
    end else begin
      if (bwait_q != 16'd0) begin
        bwait_q <= bwait_q - 16'd1;
      end

      for (g = 0; g < N; g = g + 1) begin
        if (run_q[g] && timer_q[g] != {TIMER_W{1'b0}}) begin
          timer_q[g] <= timer_q[g] - {{(TIMER_W - 1) {1'b0}}, 1'b1};
        end

        if (retry[g]) begin
          tries_q[g] <= tries_q[g] + {{(TRIES_W - 1) {1'b0}}, 1'b1};
          req_pend_q[g] <= 1'b1;
          run_q[g] <= 1'b0;
        end

        if (req_accept && offered_q[g]) begin
          offered_q[g] <= 1'b0;
          run_q[g] <= 1'b1;
          timer_q[g] <= cfg_req_timeout;
        end
        if (req_load && offer_id == g[1:0]) begin
          req_pend_q[g] <= 1'b0;
          offered_q[g]  <= 1'b1;
        end

        if (report_take && rep_id == g[1:0]) begin
          report_q[g] <= 1'b0;
          child_q[g]  <= 1'b0;
          if (state_q[g] == SFH_GAP_LOST) begin
            state_q[g]   <= SFH_GAP_FREE;
            offered_q[g] <= 1'b0;
          end
        end

        if (kill[g]) begin
          state_q[g] <= SFH_GAP_LOST;
          report_q[g] <= 1'b1;
          req_pend_q[g] <= 1'b0;
          run_q[g] <= 1'b0;
        end

        if (is_held[g] && kill_all) begin
          state_q[g] <= SFH_GAP_FREE;
        end
        if (is_held[g] && held_close) begin
          state_q[g] <= SFH_GAP_FREE;
        end
        if (is_held[g] && expire) begin
          state_q[g] <= SFH_GAP_REAL;
          first_q[g] <= expected;
          report_q[g] <= 1'b1;
          req_pend_q[g] <= 1'b1;
          tries_q[g] <= {TRIES_W{1'b0}};
          run_q[g] <= 1'b0;
        end

        if (fill_apply && fill_mask[g] && is_real[g]) begin
          report_q[g] <= 1'b1;
          if (fill_front[g] && fill_back[g]) begin
            state_q[g] <= SFH_GAP_FREE;
            req_pend_q[g] <= 1'b0;
            run_q[g] <= 1'b0;
          end else if (fill_front[g]) begin
            first_q[g] <= fill_fend;
          end else begin
            end_q[g] <= fill_first;
          end
        end

      end

      // a new gap at expected lies above every other entry
      if (open_held) begin
        state_q[free_id] <= SFH_GAP_HELD;
        first_q[free_id] <= expected;
        end_q[free_id] <= open_end;
        report_q[free_id] <= 1'b0;
        req_pend_q[free_id] <= 1'b0;
        offered_q[free_id] <= 1'b0;
        run_q[free_id] <= 1'b0;
        tries_q[free_id] <= {TRIES_W{1'b0}};
        bwait_q <= cfg_bwait;
        for (j = 0; j < N; j = j + 1) begin
          below_q[j][free_id] <= (j[1:0] != free_id);
          below_q[free_id][j] <= 1'b0;
        end
      end

      // the upper part of a split parent keeps its request state
      if (split_any) begin
        state_q[free_id] <= SFH_GAP_REAL;
        first_q[free_id] <= fill_fend;
        end_q[free_id] <= end_q[split_parent];
        report_q[free_id] <= 1'b1;
        child_q[free_id] <= 1'b1;
        req_pend_q[free_id] <= req_pend_q[split_parent];
        tries_q[free_id] <= tries_q[split_parent];
        if (req_accept && offered_q[split_parent]) begin
          offered_q[free_id] <= 1'b0;
          run_q[free_id] <= 1'b1;
          timer_q[free_id] <= cfg_req_timeout;
        end else begin
          offered_q[free_id] <= offered_q[split_parent];
          run_q[free_id] <= run_q[split_parent];
          timer_q[free_id] <= timer_q[split_parent];
        end
        for (j = 0; j < N; j = j + 1) begin
          if (j[1:0] == split_parent) begin
            below_q[j][free_id] <= 1'b1;
            below_q[free_id][j] <= 1'b0;
          end else if (j[1:0] != free_id) begin
            below_q[j][free_id] <= below_q[j][split_parent];
            below_q[free_id][j] <= below_q[split_parent][j];
          end
        end
      end
    end
  end

  // window limit base of every entry, one cycle behind its first
  always @(posedge clk) begin
    for (g = 0; g < N; g = g + 1) begin
      lim_q[g] <= first_q[g] + WINDOW;
    end
  end

  // request channel
  wire [SFH_SEQ_W-1:0] offer_span = end_q[offer_id] - first_q[offer_id];
  wire [SFH_COUNT_W-1:0] offer_count = (|offer_span[SFH_SEQ_W-1:SFH_COUNT_W]) ?
      {SFH_COUNT_W{1'b1}} : offer_span[SFH_COUNT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_data_q  <= {SFH_GAPREQ_W{1'b0}};
    end else begin
      if (req_accept) begin
        req_valid_q <= 1'b0;
      end
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_data_q <= {SFH_GAPREQ_W{1'b0}};
        req_data_q[SFH_GREQ_SESSION_LSB+:SFH_SESSION_W] <= session;
        req_data_q[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W] <= first_q[offer_id];
        req_data_q[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W] <= offer_count;
        req_data_q[SFH_GREQ_ATTEMPT_LSB+:TRIES_W] <= tries_q[offer_id];
        req_data_q[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W] <= offer_id;
      end
    end
  end

  wire first_attempt = req_data_q[SFH_GREQ_ATTEMPT_LSB+:8] == 8'd0;

  assign m_gap_tdata  = req_data_q;
  assign m_gap_tvalid = req_valid_q;
  assign evt_requests = req_accept && first_attempt;
  assign evt_retries  = req_accept && !first_attempt;

  // lost intervals, entry 0 newest
  wire lost_push = report_lost || lost_push_ext;
  wire [SFH_SEQ_W-1:0] push_first = report_lost ? first_q[rep_id] : lost_ext_first;
  wire [SFH_SEQ_W-1:0] push_last = report_lost ? end_q[rep_id] - ONE : lost_ext_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < SFH_NUM_LOST_KEPT; j = j + 1) begin
        lost_first_q[j] <= {SFH_SEQ_W{1'b0}};
        lost_last_q[j]  <= {SFH_SEQ_W{1'b0}};
      end
      lost_valid_q <= {SFH_NUM_LOST_KEPT{1'b0}};
    end else if (lost_push) begin
      for (j = SFH_NUM_LOST_KEPT - 1; j > 0; j = j - 1) begin
        lost_first_q[j] <= lost_first_q[j-1];
        lost_last_q[j]  <= lost_last_q[j-1];
      end
      lost_first_q[0] <= push_first;
      lost_last_q[0] <= push_last;
      lost_valid_q <= {lost_valid_q[SFH_NUM_LOST_KEPT-2:0], 1'b1};
    end
  end

  assign evt_lost = report_lost;

  // reports
  wire [SFH_SEQ_W-1:0] rep_span = end_q[rep_id] - first_q[rep_id];

  assign report_valid = rep_any;
  assign report_id = rep_id;
  assign report_state = state_q[rep_id];
  assign report_first = first_q[rep_id];
  assign report_count = (state_q[rep_id] == SFH_GAP_FREE) ? {SFH_COUNT_W{1'b0}} :
      (|rep_span[SFH_SEQ_W-1:SFH_COUNT_W]) ? {SFH_COUNT_W{1'b1}} : rep_span[SFH_COUNT_W-1:0];

  // flattened views
  genvar gv;
  generate
    for (gv = 0; gv < N; gv = gv + 1) begin : g_flat
      assign gap_state[gv*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] = state_q[gv];
      assign gap_first[gv*SFH_SEQ_W+:SFH_SEQ_W] = first_q[gv];
      assign gap_end[gv*SFH_SEQ_W+:SFH_SEQ_W] = end_q[gv];
      assign gap_lim[gv*SFH_SEQ_W+:SFH_SEQ_W] = lim_q[gv];
      assign gap_rank[gv*SFH_GAP_ID_W+:SFH_GAP_ID_W] = rank[gv];
    end
    for (gv = 0; gv < SFH_NUM_LOST_KEPT; gv = gv + 1) begin : g_lost
      assign lost_first[gv*SFH_SEQ_W+:SFH_SEQ_W] = lost_first_q[gv];
      assign lost_last[gv*SFH_SEQ_W+:SFH_SEQ_W]  = lost_last_q[gv];
    end
  endgenerate

  assign lost_valid = lost_valid_q;
  assign real_open = |is_real;
  assign held_open = |is_held;
  assign held_end = end_q[held_id];
  assign held_expired = bwait_q == 16'd0;
  assign free_avail = free_any;
  assign open_count = open_n;

  assign changed = open_held || held_close || expire || fill_apply || (|kill) ||
      (held_open && kill_all) || report_lost;

endmodule
