module sfh_arb_req (
    clk,
    rst_n,
    cfg_req_timeout,
    cfg_retry_limit,
    session,
    gap_first,
    gap_end,
    is_real,
    start,
    alloc,
    stop,
    retire,
    freeze,
    split,
    split_parent,
    split_child,
    give_up,
    m_gap_tdata,
    m_gap_tvalid,
    m_gap_tready,
    evt_requests,
    evt_retries
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [SFH_TIMEOUT_W-1:0] cfg_req_timeout;
  input wire [SFH_RETRY_W-1:0] cfg_retry_limit;
  input wire [SFH_SESSION_W-1:0] session;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  input wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_end;

  input wire [SFH_NUM_GAPS-1:0] is_real;
  input wire [SFH_NUM_GAPS-1:0] start;
  input wire [SFH_NUM_GAPS-1:0] alloc;
  input wire [SFH_NUM_GAPS-1:0] stop;
  input wire [SFH_NUM_GAPS-1:0] retire;
  input wire [SFH_NUM_GAPS-1:0] freeze;
  input wire split;
  input wire [SFH_GAP_ID_W-1:0] split_parent;
  input wire [SFH_GAP_ID_W-1:0] split_child;

  output wire [SFH_NUM_GAPS-1:0] give_up;

  output wire [SFH_GAPREQ_W-1:0] m_gap_tdata;
  output wire m_gap_tvalid;
  input wire m_gap_tready;

  output wire evt_requests;
  output wire evt_retries;

  localparam integer N = SFH_NUM_GAPS;
  localparam integer TIMER_W = SFH_TIMEOUT_W;
  localparam integer TRIES_W = SFH_RETRY_W;
  localparam integer LIFE_W = SFH_TIMEOUT_W + 1;
  localparam [TIMER_W-1:0] TIMER_ONE = 1;
  localparam [TRIES_W-1:0] TRIES_ONE = 1;
  localparam [LIFE_W-1:0] LIFE_ONE = 1;
  localparam [LIFE_W-1:0] LIFE_SLACK = SFH_GAP_LIFE_SLACK[LIFE_W-1:0];

  integer g;
  integer k;

  reg [N-1:0] pend_q;
  reg [N-1:0] offered_q;
  reg [N-1:0] run_q;
  reg [N-1:0] started_q;
  reg [TRIES_W-1:0] tries_q[0:N-1];
  reg [TIMER_W-1:0] timer_q[0:N-1];
  reg [LIFE_W-1:0] life_q[0:N-1];
  reg [TRIES_W-1:0] laps_q[0:N-1];
  reg [SFH_GAP_ID_W-1:0] turn_q;

  reg [SFH_GAPREQ_W-1:0] req_data_q;
  reg req_valid_q;

  wire [LIFE_W-1:0] timeout_ext = {1'b0, cfg_req_timeout};

  // timeouts and the life limit, one action per entry per cycle
  reg [N-1:0] expired;
  reg [N-1:0] deadline;
  reg [N-1:0] retry;

  always @(*) begin
    for (g = 0; g < N; g = g + 1) begin
      expired[g] = is_real[g] && run_q[g] && (timer_q[g] == {TIMER_W{1'b0}}) && !freeze[g];
      deadline[g] = is_real[g] && (life_q[g] == {LIFE_W{1'b0}}) &&
          (laps_q[g] >= cfg_retry_limit) && !freeze[g];
      retry[g] = expired[g] && !deadline[g] && (tries_q[g] < cfg_retry_limit);
    end
  end

  assign give_up = (expired & ~retry) | deadline;

  // round robin from the entry after the last one loaded
  reg [SFH_GAP_ID_W-1:0] offer_id;
  reg [SFH_GAP_ID_W-1:0] probe;
  wire [N-1:0] want = is_real & pend_q;
  wire offer_any = |want;

  always @(*) begin
    offer_id = turn_q;
    for (k = N - 1; k >= 0; k = k - 1) begin
      probe = turn_q + k[SFH_GAP_ID_W-1:0];
      if (want[probe]) begin
        offer_id = probe;
      end
    end
  end

  wire req_accept = req_valid_q && m_gap_tready;
  wire req_load = !req_valid_q && offer_any;

  // next state per entry
  reg [N-1:0] pend_d;
  reg [N-1:0] offered_d;
  reg [N-1:0] run_d;
  reg [N-1:0] started_d;
  reg [TRIES_W-1:0] tries_d[0:N-1];
  reg [TIMER_W-1:0] timer_d[0:N-1];
  reg [LIFE_W-1:0] life_d[0:N-1];
  reg [TRIES_W-1:0] laps_d[0:N-1];

  always @(*) begin
    for (g = 0; g < N; g = g + 1) begin
      pend_d[g] = pend_q[g];
      offered_d[g] = offered_q[g];
      run_d[g] = run_q[g];
      started_d[g] = started_q[g];
      tries_d[g] = tries_q[g];
      timer_d[g] = timer_q[g];
      life_d[g] = life_q[g];
      laps_d[g] = laps_q[g];

      if (run_q[g] && timer_q[g] != {TIMER_W{1'b0}}) begin
        timer_d[g] = timer_q[g] - TIMER_ONE;
      end

      // the life runs for the slack and then one timeout per retry allowed, whatever the retries do
      if (is_real[g] && life_q[g] != {LIFE_W{1'b0}}) begin
        life_d[g] = life_q[g] - LIFE_ONE;
      end else if (is_real[g] && laps_q[g] < cfg_retry_limit) begin
        life_d[g] = timeout_ext - LIFE_ONE;
        laps_d[g] = laps_q[g] + TRIES_ONE;
      end

      if (retry[g]) begin
        tries_d[g] = tries_q[g] + TRIES_ONE;
        pend_d[g]  = 1'b1;
        run_d[g]   = 1'b0;
      end

      // a request left over from a freed entry starts nothing
      if (req_accept && offered_q[g]) begin
        offered_d[g] = 1'b0;
      end
      // the life starts when the first request falls due and again when that request is accepted
      if (req_accept && offered_q[g] && is_real[g]) begin
        run_d[g]   = 1'b1;
        timer_d[g] = cfg_req_timeout;
        if (!started_q[g]) begin
          started_d[g] = 1'b1;
          life_d[g] = timeout_ext + LIFE_SLACK;
          laps_d[g] = {TRIES_W{1'b0}};
        end
      end
      if (req_load && offer_id == g[SFH_GAP_ID_W-1:0]) begin
        pend_d[g] = 1'b0;
        offered_d[g] = 1'b1;
      end

      if (retire[g]) begin
        offered_d[g] = 1'b0;
      end

      if (stop[g]) begin
        pend_d[g] = 1'b0;
        run_d[g] = 1'b0;
        started_d[g] = 1'b0;
      end

      if (start[g]) begin
        pend_d[g] = 1'b1;
        run_d[g] = 1'b0;
        started_d[g] = 1'b0;
        tries_d[g] = {TRIES_W{1'b0}};
        life_d[g] = timeout_ext + LIFE_SLACK;
        laps_d[g] = {TRIES_W{1'b0}};
      end

      if (alloc[g]) begin
        pend_d[g] = 1'b0;
        offered_d[g] = 1'b0;
        run_d[g] = 1'b0;
        started_d[g] = 1'b0;
        tries_d[g] = {TRIES_W{1'b0}};
      end
    end
  end

  // the upper part of a split carries on the request state and life of its parent
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {N{1'b0}};
      offered_q <= {N{1'b0}};
      run_q <= {N{1'b0}};
      started_q <= {N{1'b0}};
      turn_q <= {SFH_GAP_ID_W{1'b0}};
      for (g = 0; g < N; g = g + 1) begin
        tries_q[g] <= {TRIES_W{1'b0}};
        timer_q[g] <= {TIMER_W{1'b0}};
        life_q[g]  <= {LIFE_W{1'b0}};
        laps_q[g]  <= {TRIES_W{1'b0}};
      end
    end else begin
      for (g = 0; g < N; g = g + 1) begin
        if (split && split_child == g[SFH_GAP_ID_W-1:0]) begin
          pend_q[g] <= pend_d[split_parent];
          offered_q[g] <= offered_d[split_parent];
          run_q[g] <= run_d[split_parent];
          started_q[g] <= started_d[split_parent];
          tries_q[g] <= tries_d[split_parent];
          timer_q[g] <= timer_d[split_parent];
          life_q[g] <= life_d[split_parent];
          laps_q[g] <= laps_d[split_parent];
        end else begin
          pend_q[g] <= pend_d[g];
          offered_q[g] <= offered_d[g];
          run_q[g] <= run_d[g];
          started_q[g] <= started_d[g];
          tries_q[g] <= tries_d[g];
          timer_q[g] <= timer_d[g];
          life_q[g] <= life_d[g];
          laps_q[g] <= laps_d[g];
        end
      end

      if (req_load) begin
        turn_q <= offer_id + {{(SFH_GAP_ID_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // request register
  wire [SFH_SEQ_W-1:0] offer_first = gap_first[offer_id*SFH_SEQ_W+:SFH_SEQ_W];
  wire [SFH_SEQ_W-1:0] offer_span = gap_end[offer_id*SFH_SEQ_W+:SFH_SEQ_W] - offer_first;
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
        req_data_q[SFH_GREQ_FIRST_LSB+:SFH_SEQ_W] <= offer_first;
        req_data_q[SFH_GREQ_COUNT_LSB+:SFH_COUNT_W] <= offer_count;
        req_data_q[SFH_GREQ_ATTEMPT_LSB+:TRIES_W] <= tries_q[offer_id];
        req_data_q[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W] <= offer_id;
      end
    end
  end

  wire first_attempt = req_data_q[SFH_GREQ_ATTEMPT_LSB+:SFH_GREQ_ATTEMPT_W] == {SFH_GREQ_ATTEMPT_W{1'b0}};

  assign m_gap_tdata  = req_data_q;
  assign m_gap_tvalid = req_valid_q;
  assign evt_requests = req_accept && first_attempt;
  assign evt_retries  = req_accept && !first_attempt;

endmodule
