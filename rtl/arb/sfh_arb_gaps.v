module sfh_arb_gaps (
    clk,
    rst_n,
    cfg_bwait,
    cfg_req_timeout,
    cfg_retry_limit,
    session,
    expected,
    open_held,
    open_end,
    held_close,
    expire,
    expire_lost,
    fill_apply,
    fill_mask,
    fill_front,
    fill_back,
    fill_first,
    fill_fend,
    fill_skip,
    search,
    search_from,
    search_set,
    search_dist,
    kill_oldest,
    kill_all,
    freeze,
    report_take,
    report_valid,
    report_id,
    report_state,
    report_first,
    report_count,
    gap_state,
    gap_first,
    gap_end,
    gap_lim,
    gap_rank,
    gap_mixed,
    gap_narrow,
    real_open,
    held_open,
    held_end,
    held_expired,
    free_avail,
    lost_open,
    open_count,
    m_gap_tdata,
    m_gap_tvalid,
    m_gap_tready,
    lost_push_ext,
    lost_ext_first,
    lost_ext_last,
    lost_first,
    lost_last,
    lost_valid,
    changed,
    evt_requests,
    evt_retries,
    evt_lost
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [SFH_BWAIT_W-1:0] cfg_bwait;
  input wire [SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  input wire [SFH_RETRY_W-1:0] cfg_retry_limit;
  input wire [SFH_SESSION_W-1:0] session;
  input wire [SFH_SEQ_W-1:0] expected;

  input wire open_held;
  input wire [SFH_SEQ_W-1:0] open_end;
  input wire held_close;
  input wire expire;
  input wire expire_lost;
  input wire fill_apply;
  input wire [SFH_NUM_GAPS-1:0] fill_mask;
  input wire [SFH_NUM_GAPS-1:0] fill_front;
  input wire [SFH_NUM_GAPS-1:0] fill_back;
  input wire [SFH_SEQ_W-1:0] fill_first;
  input wire [SFH_SEQ_W-1:0] fill_fend;
  input wire [SFH_MAP_LEN_W-1:0] fill_skip;
  input wire search;
  input wire [SFH_MAP_INDEX_W-1:0] search_from;
  input wire search_set;
  output wire [SFH_MAP_LEN_W-1:0] search_dist;
  input wire kill_oldest;
  input wire kill_all;
  input wire [SFH_NUM_GAPS-1:0] freeze;

  input wire report_take;
  output wire report_valid;
  output wire [SFH_GAP_ID_W-1:0] report_id;
  output wire [SFH_GAP_STATE_W-1:0] report_state;
  output wire [SFH_SEQ_W-1:0] report_first;
  output wire [SFH_MK_SPAN_W-1:0] report_count;

  output wire [SFH_NUM_GAPS*SFH_GAP_STATE_W-1:0] gap_state;
  output wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  output wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_end;
  output wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_lim;
  output wire [SFH_NUM_GAPS*SFH_GAP_ID_W-1:0] gap_rank;
  output wire [SFH_NUM_GAPS-1:0] gap_mixed;
  output wire [SFH_NUM_GAPS-1:0] gap_narrow;
  output wire real_open;
  output wire held_open;
  output wire [SFH_SEQ_W-1:0] held_end;
  output wire held_expired;
  output wire free_avail;
  output wire lost_open;
  output wire [SFH_OPEN_GAPS_W-1:0] open_count;

  output wire [SFH_GAPREQ_W-1:0] m_gap_tdata;
  output wire m_gap_tvalid;
  input wire m_gap_tready;

  input wire lost_push_ext;
  input wire [SFH_SEQ_W-1:0] lost_ext_first;
  input wire [SFH_SEQ_W-1:0] lost_ext_last;
  output wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_first;
  output wire [SFH_NUM_LOST_KEPT*SFH_SEQ_W-1:0] lost_last;
  output wire [SFH_NUM_LOST_KEPT-1:0] lost_valid;

  output wire changed;
  output wire evt_requests;
  output wire evt_retries;
  output wire evt_lost;

  localparam integer N = SFH_NUM_GAPS;
  localparam [SFH_SEQ_W-1:0] WINDOW = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_REPLAY_DEPTH};
  localparam [SFH_SEQ_W-1:0] ONE = 1;
  localparam [SFH_MAP_LEN_W-1:0] MAP_ALL = {1'b1, {(SFH_MAP_LEN_W - 1) {1'b0}}};

  reg [SFH_GAP_STATE_W-1:0] state_q[0:N-1];
  reg [SFH_SEQ_W-1:0] first_q[0:N-1];
  reg [SFH_SEQ_W-1:0] end_q[0:N-1];
  reg [SFH_SEQ_W-1:0] lim_q[0:N-1];
  reg [N-1:0] report_q;
  reg [N-1:0] child_q;
  reg [N-1:0] below_q[0:N-1];
  reg [N-1:0] mixed_q;
  reg [N-1:0] narrow_q;
  reg [SFH_BWAIT_W-1:0] bwait_q;

  reg [SFH_SEQ_W-1:0] lost_first_q[0:SFH_NUM_LOST_KEPT-1];
  reg [SFH_SEQ_W-1:0] lost_last_q[0:SFH_NUM_LOST_KEPT-1];
  reg [SFH_NUM_LOST_KEPT-1:0] lost_valid_q;

  integer g;
  integer j;

  // entry classes
  reg [N-1:0] is_real;
  reg [N-1:0] is_held;
  reg [N-1:0] is_lost;
  reg [N-1:0] is_free;
  reg [N-1:0] is_oldest;
  reg [SFH_GAP_ID_W-1:0] rank[0:N-1];
  reg [SFH_GAP_ID_W-1:0] held_id;
  reg [SFH_GAP_ID_W-1:0] free_id;
  reg free_any;
  reg [SFH_GAP_ID_W-1:0] rep_id;
  reg rep_any;
  reg [SFH_OPEN_GAPS_W-1:0] open_n;

  always @(*) begin
    held_id  = 2'd0;
    free_id  = 2'd0;
    free_any = 1'b0;
    rep_id   = 2'd0;
    rep_any  = 1'b0;
    open_n   = {SFH_OPEN_GAPS_W{1'b0}};
    for (g = N - 1; g >= 0; g = g - 1) begin
      is_real[g] = state_q[g] == SFH_GAP_REAL;
      is_held[g] = state_q[g] == SFH_GAP_HELD;
      is_lost[g] = state_q[g] == SFH_GAP_LOST;
      is_free[g] = (state_q[g] == SFH_GAP_FREE) && !report_q[g];
      if (is_held[g]) begin
        held_id = g[SFH_GAP_ID_W-1:0];
      end
      if (is_free[g]) begin
        free_id  = g[SFH_GAP_ID_W-1:0];
        free_any = 1'b1;
      end
    end
    // the new upper entry of a split is reported after its parent
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (report_q[g] && child_q[g]) begin
        rep_id  = g[SFH_GAP_ID_W-1:0];
        rep_any = 1'b1;
      end
    end
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (report_q[g] && !child_q[g]) begin
        rep_id  = g[SFH_GAP_ID_W-1:0];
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
      open_n = open_n + {{(SFH_OPEN_GAPS_W - 1) {1'b0}}, is_real[g] | is_held[g]};
    end
  end

  // the entry whose first moves to the end of a fill, past the rows already delivered
  reg skip_any;
  reg [SFH_GAP_ID_W-1:0] skip_id;

  always @(*) begin
    skip_any = 1'b0;
    skip_id  = 2'd0;
    for (g = 0; g < N; g = g + 1) begin
      if (fill_apply && fill_mask[g] && is_real[g] && fill_front[g] && !fill_back[g]) begin
        skip_any = 1'b1;
        skip_id  = g[SFH_GAP_ID_W-1:0];
      end
    end
  end

  // the rows passed were found by the search at the decision
  wire [SFH_SEQ_W-1:0] skip_from = fill_fend;
  wire [SFH_MAP_LEN_W-1:0] skip_dist = mixed_q[skip_id] ? fill_skip : {SFH_MAP_LEN_W{1'b0}};
  wire [SFH_SEQ_W-1:0] skip_first = skip_from + {{(SFH_SEQ_W - SFH_MAP_LEN_W) {1'b0}}, skip_dist};
  wire skip_close = skip_first >= end_q[skip_id];

  // entries given up, filled, split or taking a fill into their middle
  wire [N-1:0] give_up;
  reg [N-1:0] kill;
  reg [N-1:0] filled;
  reg [N-1:0] split_src;
  reg [N-1:0] absorb;

  always @(*) begin
    for (g = 0; g < N; g = g + 1) begin
      kill[g] = is_real[g] && (give_up[g] || kill_all || (kill_oldest && is_oldest[g]));
      filled[g] = fill_apply && fill_mask[g] && is_real[g] && fill_front[g] &&
          (fill_back[g] || skip_close);
      split_src[g] = fill_apply && fill_mask[g] && !fill_front[g] && !fill_back[g] &&
          free_any && !mixed_q[g];
      absorb[g] = fill_apply && fill_mask[g] && is_real[g] && !fill_front[g] && !fill_back[g] &&
          !(free_any && !mixed_q[g]);
    end
  end

  wire report_lost = report_take && (state_q[rep_id] == SFH_GAP_LOST);

  // split target, the lowest free entry
  wire split_any = |split_src;
  reg [SFH_GAP_ID_W-1:0] split_parent;

  always @(*) begin
    split_parent = 2'd0;
    for (g = N - 1; g >= 0; g = g - 1) begin
      if (split_src[g]) begin
        split_parent = g[SFH_GAP_ID_W-1:0];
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
        mixed_q[g] <= 1'b0;
        for (j = 0; j < N; j = j + 1) begin
          below_q[g][j] <= 1'b0;
        end
      end
      bwait_q <= {SFH_BWAIT_W{1'b0}};
    end else begin
      if (bwait_q != {SFH_BWAIT_W{1'b0}}) begin
        bwait_q <= bwait_q - {{(SFH_BWAIT_W - 1) {1'b0}}, 1'b1};
      end

      for (g = 0; g < N; g = g + 1) begin
        if (report_take && rep_id == g[SFH_GAP_ID_W-1:0]) begin
          report_q[g] <= 1'b0;
          child_q[g]  <= 1'b0;
          if (state_q[g] == SFH_GAP_LOST) begin
            state_q[g] <= SFH_GAP_FREE;
          end
        end

        if (kill[g]) begin
          state_q[g]  <= SFH_GAP_LOST;
          report_q[g] <= 1'b1;
        end

        if (is_held[g] && kill_all) begin
          state_q[g] <= SFH_GAP_FREE;
        end
        if (is_held[g] && held_close) begin
          state_q[g] <= SFH_GAP_FREE;
        end
        // a gap past the window while a walk holds the base is lost as it leaves B-wait
        if (is_held[g] && expire) begin
          state_q[g]  <= expire_lost ? SFH_GAP_LOST : SFH_GAP_REAL;
          first_q[g]  <= expected;
          report_q[g] <= 1'b1;
        end

        if (fill_apply && fill_mask[g] && is_real[g] && !absorb[g]) begin
          report_q[g] <= 1'b1;
          if (filled[g]) begin
            state_q[g] <= SFH_GAP_FREE;
          end else if (fill_front[g]) begin
            first_q[g] <= skip_first;
          end else begin
            end_q[g] <= fill_first;
          end
        end
        if (absorb[g]) begin
          mixed_q[g] <= 1'b1;
        end

      end

      // a new gap at expected lies above every other entry
      if (open_held) begin
        state_q[free_id] <= SFH_GAP_HELD;
        first_q[free_id] <= expected;
        end_q[free_id] <= open_end;
        report_q[free_id] <= 1'b0;
        mixed_q[free_id] <= 1'b0;
        bwait_q <= cfg_bwait;
        for (j = 0; j < N; j = j + 1) begin
          below_q[j][free_id] <= (j[SFH_GAP_ID_W-1:0] != free_id);
          below_q[free_id][j] <= 1'b0;
        end
      end

      // the upper part of a split lies directly above its parent
      if (split_any) begin
        state_q[free_id] <= SFH_GAP_REAL;
        first_q[free_id] <= fill_fend;
        end_q[free_id] <= end_q[split_parent];
        report_q[free_id] <= 1'b1;
        child_q[free_id] <= 1'b1;
        mixed_q[free_id] <= 1'b0;
        for (j = 0; j < N; j = j + 1) begin
          if (j[SFH_GAP_ID_W-1:0] == split_parent) begin
            below_q[j][free_id] <= 1'b1;
            below_q[free_id][j] <= 1'b0;
          end else if (j[SFH_GAP_ID_W-1:0] != free_id) begin
            below_q[j][free_id] <= below_q[j][split_parent];
            below_q[free_id][j] <= below_q[split_parent][j];
          end
        end
      end
    end
  end

  // window limit of every entry, one cycle behind its first
  // The sum saturates, because a limit past 2^64 cannot be passed and must not wrap to a low value.
  genvar gw;
  generate
    for (gw = 0; gw < N; gw = gw + 1) begin : g_lim
      wire [SFH_SEQ_W:0] lim_sum = {1'b0, first_q[gw]} + {1'b0, WINDOW};

      always @(posedge clk) begin
        lim_q[gw] <= lim_sum[SFH_SEQ_W] ? {SFH_SEQ_W{1'b1}} : lim_sum[SFH_SEQ_W-1:0];
      end
    end
  endgenerate

  // delivered map, changed by one range per cycle
  wire [SFH_SEQ_W-1:0] open_span = open_end - expected;
  wire [SFH_SEQ_W-1:0] absorb_span = fill_fend - fill_first;
  reg map_change;
  reg map_set;
  reg [SFH_MAP_INDEX_W-1:0] change_first;
  reg [SFH_MAP_LEN_W-1:0] change_len;

  always @(*) begin
    map_change = 1'b0;
    map_set = 1'b0;
    change_first = expected[SFH_MAP_INDEX_W-1:0];
    change_len = (|open_span[SFH_SEQ_W-1:SFH_MAP_INDEX_W]) ? MAP_ALL : open_span[SFH_MAP_LEN_W-1:0];
    if (open_held) begin
      map_change = 1'b1;
    end else if (|absorb) begin
      map_change = 1'b1;
      map_set = 1'b1;
      change_first = fill_first[SFH_MAP_INDEX_W-1:0];
      change_len = (|absorb_span[SFH_SEQ_W-1:SFH_MAP_INDEX_W]) ? MAP_ALL :
          absorb_span[SFH_MAP_LEN_W-1:0];
    end else if (skip_any) begin
      map_change   = 1'b1;
      change_first = skip_from[SFH_MAP_INDEX_W-1:0];
      change_len   = skip_dist;
    end
  end

  sfh_arb_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .change      (map_change),
      .change_set  (map_set),
      .change_first(change_first),
      .change_len  (change_len),
      .search      (search),
      .search_from (search_from),
      .search_set  (search_set),
      .search_dist (search_dist)
  );

  // per-entry flags of the fill decision
  reg [N-1:0] narrow_now;

  always @(*) begin
    for (g = 0; g < N; g = g + 1) begin
      narrow_now[g] = (end_q[g] - first_q[g]) <= WINDOW;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_q <= {N{1'b0}};
    end else begin
      narrow_q <= narrow_now;
    end
  end

  assign gap_mixed  = mixed_q;
  assign gap_narrow = narrow_q;

  // request scheduler
  wire [N-1:0] held_start = (expire && !expire_lost) ? is_held : {N{1'b0}};
  wire [N-1:0] alloc = open_held ? ({{(N - 1) {1'b0}}, 1'b1} << free_id) : {N{1'b0}};
  wire [N-1:0] retire = report_lost ? ({{(N - 1) {1'b0}}, 1'b1} << rep_id) : {N{1'b0}};

  sfh_arb_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session        (session),
      .gap_first      (gap_first),
      .gap_end        (gap_end),
      .is_real        (is_real),
      .start          (held_start),
      .alloc          (alloc),
      .stop           (kill | filled),
      .retire         (retire),
      .freeze         (freeze),
      .split          (split_any),
      .split_parent   (split_parent),
      .split_child    (free_id),
      .give_up        (give_up),
      .m_gap_tdata    (m_gap_tdata),
      .m_gap_tvalid   (m_gap_tvalid),
      .m_gap_tready   (m_gap_tready),
      .evt_requests   (evt_requests),
      .evt_retries    (evt_retries)
  );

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
  assign report_count = (state_q[rep_id] == SFH_GAP_FREE) ? {SFH_MK_SPAN_W{1'b0}} :
      (|rep_span[SFH_SEQ_W-1:SFH_MK_SPAN_W]) ? {SFH_MK_SPAN_W{1'b1}} : rep_span[SFH_MK_SPAN_W-1:0];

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
  assign lost_open = |is_lost;
  assign open_count = open_n;

  assign changed = open_held || held_close || expire || fill_apply || (|kill) ||
      (held_open && kill_all) || report_lost;

endmodule
