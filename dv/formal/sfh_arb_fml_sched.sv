module sfh_arb_fml_sched #(
    parameter int READY_WITHIN = 2,
    parameter int FREEZE_MAX   = 8
) (
    input logic       clk,
    input logic [3:0] alloc,
    input logic [3:0] start,
    input logic [3:0] drop,
    input logic [3:0] stop_free,
    input logic [3:0] retire,
    input logic [3:0] freeze,
    input logic       split,
    input logic [1:0] split_parent,
    input logic [1:0] split_child,
    input logic       m_gap_tready,
    input logic [2:0] cfg_timeout_free,
    input logic [1:0] cfg_retry_free
);

  `include "sfh_params.vh"

  localparam int N = SFH_NUM_GAPS;

  localparam logic [1:0] E_FREE = 2'd0;
  localparam logic [1:0] E_HELD = 2'd1;
  localparam logic [1:0] E_REAL = 2'd2;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  wire rst_n = !init_q;

  // configuration, constant after reset
  logic [2:0] timeout_q;
  logic [1:0] retry_q;

  always_ff @(posedge clk) begin
    timeout_q <= cfg_timeout_free;
    retry_q   <= cfg_retry_free;
  end

  always_comb begin
    assume (cfg_timeout_free != 3'd0);
    if (!init_q) begin
      assume (cfg_timeout_free == timeout_q);
      assume (cfg_retry_free == retry_q);
    end
  end

  wire [23:0] cfg_req_timeout = {21'd0, cfg_timeout_free};
  wire [3:0] cfg_retry_limit = {2'd0, cfg_retry_free};

  // abstract gap table: an entry is allocated held, made real when b-wait ends or freed while
  // held, split into a free entry, and freed by a fill or given up, as sfh_arb_gaps drives the
  // scheduler
  logic [N-1:0][1:0] entry_q;
  logic [N-1:0] is_real;
  logic [N-1:0] is_held;
  logic [N-1:0] is_free;
  logic [N-1:0] give_up;
  logic [N-1:0] stop;
  logic [159:0] m_gap_tdata;
  logic m_gap_tvalid;

  always_comb begin
    for (int g = 0; g < N; g++) begin
      is_real[g] = entry_q[g] == E_REAL;
      is_held[g] = entry_q[g] == E_HELD;
      is_free[g] = entry_q[g] == E_FREE;
    end
  end

  assign stop = is_real & (give_up | stop_free);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int g = 0; g < N; g++) begin
        if (alloc[g]) entry_q[g] <= E_HELD;
        if (start[g]) entry_q[g] <= E_REAL;
        if (drop[g]) entry_q[g] <= E_FREE;
        if (stop[g]) entry_q[g] <= E_FREE;
      end
      if (split) entry_q[split_child] <= E_REAL;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((alloc & ~is_free) == '0);
      assume ((alloc & (alloc - 4'd1)) == '0);
      assume ((start & ~is_held) == '0);
      assume ((drop & ~is_held) == '0);
      assume ((drop & start) == '0);
      assume (!split || (is_real[split_parent] && is_free[split_child] && !stop[split_parent]));
      assume (!split || !alloc[split_child]);
    end
  end

  sfh_arb_req u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_req_timeout(cfg_req_timeout),
      .cfg_retry_limit(cfg_retry_limit),
      .session        (64'd0),
      .gap_first      (256'd0),
      .gap_end        (256'd0),
      .is_real        (is_real),
      .start          (start),
      .alloc          (alloc),
      .stop           (stop),
      .retire         (retire),
      .freeze         (freeze),
      .split          (split),
      .split_parent   (split_parent),
      .split_child    (split_child),
      .give_up        (give_up),
      .m_gap_tdata    (m_gap_tdata),
      .m_gap_tvalid   (m_gap_tvalid),
      .m_gap_tready   (m_gap_tready),
      .evt_requests   (),
      .evt_retries    ()
  );

  // a fill frame in flight holds an entry's timeout for at most FREEZE_MAX cycles
  logic [N-1:0][3:0] frozen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frozen_q <= '0;
    else begin
      for (int g = 0; g < N; g++) frozen_q[g] <= freeze[g] ? frozen_q[g] + 4'd1 : 4'd0;

      // the upper part of a split is still inside the fill frame that split it
      if (split)
        frozen_q[split_child] <= freeze[split_parent] ? frozen_q[split_parent] + 4'd1 : 4'd0;
    end
  end

  always_comb begin
    for (int g = 0; g < N; g++) begin
      if (rst_n && frozen_q[g] >= FREEZE_MAX) assume (!freeze[g]);
    end
  end

  // the request sink accepts within READY_WITHIN cycles of a valid request
  logic [7:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 8'd0;
    else if (!m_gap_tvalid || m_gap_tready) wait_q <= 8'd0;
    else wait_q <= wait_q + 8'd1;
  end

`ifdef SCHED_TIMED
  always_comb begin
    if (rst_n && m_gap_tvalid) assume (m_gap_tready || wait_q < READY_WITHIN - 1);
  end
`endif

  // bookkeeping: age since the end of b-wait or the acceptance of the gap's first request, and
  // time an entry has been waiting for its request to be accepted. The wait of the upper
  // part of a split starts at the split, because its parent may be served first.
  wire req_accept = m_gap_tvalid && m_gap_tready;
  wire [N-1:0] offered = u_req.offered_q;
  wire [N-1:0] pending = u_req.pend_q;
  wire [N-1:0] accepted = req_accept ? offered : '0;
  wire first_request = m_gap_tdata[SFH_GREQ_ATTEMPT_LSB+:SFH_GREQ_ATTEMPT_W] == '0;
  wire [N-1:0] restart = first_request ? accepted : '0;
  wire split_any = split;

  logic [N-1:0] run_q;
  logic [N-1:0][7:0] age_q;
  logic [N-1:0][7:0] due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      age_q <= '0;
      due_q <= '0;
    end else begin
      for (int g = 0; g < N; g++) begin
        run_q[g] <= is_real[g] && (run_q[g] || accepted[g]);
        age_q[g] <= !is_real[g] || restart[g] ? 8'd1 :
            (age_q[g] == 8'hff ? age_q[g] : age_q[g] + 8'd1);
        due_q[g] <= !(is_real[g] && (pending[g] || offered[g])) || accepted[g] ? 8'd0 :
            (due_q[g] == 8'hff ? due_q[g] : due_q[g] + 8'd1);
      end
      if (split_any) begin
        run_q[split_child] <= run_q[split_parent] || accepted[split_parent];
        age_q[split_child] <= restart[split_parent] ? 8'd1 : age_q[split_parent] + 8'd1;
        due_q[split_child] <= 8'd0;
      end
    end
  end

  // other entries loaded while an entry has a request due
  logic [N-1:0][2:0] served_q;
  logic req_valid_prev_q;
  wire req_load = m_gap_tvalid && !req_valid_prev_q;
  wire [1:0] load_id = m_gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_prev_q <= 1'b0;
      served_q <= '0;
    end else begin
      req_valid_prev_q <= m_gap_tvalid && !m_gap_tready;
      for (int g = 0; g < N; g++) begin
        if (!(is_real[g] && pending[g])) served_q[g] <= '0;
        else if (req_load && load_id != g[1:0] && served_q[g] != 3'd7)
          served_q[g] <= served_q[g] + 3'd1;
      end
      if (split_any) served_q[split_child] <= '0;
    end
  end

  wire [7:0] timeout = {5'd0, cfg_timeout_free};
  wire [7:0] retries = {6'd0, cfg_retry_free};
  wire [7:0] slack = SFH_GAP_LIFE_SLACK[7:0];
  wire [7:0] freeze_ext = FREEZE_MAX[7:0];
  wire [7:0] life_bound = timeout * (retries + 8'd1) + slack + 8'd1 + freeze_ext;
  wire [7:0] due_bound = 8'd5 * READY_WITHIN[7:0] + 8'd4;

  // scenarios the run must reach
  c_sched_retry :
  cover property (@(posedge clk) rst_n && |(accepted & run_q));

  c_sched_split :
  cover property (@(posedge clk) rst_n && split_any && |run_q);

  c_sched_four :
  cover property (@(posedge clk) rst_n && (pending | offered) == 4'hf);

  for (genvar g = 0; g < N; g++) begin : g_entry
    wire live = is_real[g] && run_q[g];
    wire aging = is_real[g];
    wire waiting = is_real[g] && (pending[g] || offered[g]);
    wire [7:0] life = u_req.life_q[g][7:0];
    wire [7:0] laps = {4'd0, u_req.laps_q[g]};
    wire [1:0] turn_gap = g[1:0] - u_req.turn_q;

`ifdef FORMAL
    f_sched_life :
    assert property (@(posedge clk) !rst_n || !aging || age_q[g] <= life_bound);

    f_sched_fair :
    assert property (@(posedge clk) !rst_n || !(is_real[g] && pending[g]) || served_q[g] <= 3'd3);

`ifdef SCHED_TIMED
    f_sched_due :
    assert property (@(posedge clk) !rst_n || !waiting || due_q[g] < due_bound);

    // cycles still to wait: one request of each entry ahead in the round robin, after the one
    // in the register drains
    wire [7:0] ahead = {6'd0, turn_gap};
    wire [7:0] slot = READY_WITHIN[7:0] + 8'd1;
    wire [7:0] drain = READY_WITHIN[7:0] - 8'd1 - wait_q;
    wire [7:0] to_go = offered[g] ? drain :
        (u_req.req_valid_q ? drain + 8'd1 + slot * ahead + READY_WITHIN[7:0] :
        slot * ahead + READY_WITHIN[7:0]);

    f_inv_due :
    assert property (@(posedge clk) !rst_n || !waiting || due_q[g] + to_go < due_bound);

    f_inv_wait :
    assert property (@(posedge clk) !rst_n || (wait_q < READY_WITHIN[7:0] && (wait_q == 8'd0 || m_gap_tvalid)));
`endif

    // invariants that make the properties above inductive
    f_inv_started :
    assert property (@(posedge clk) !rst_n || (u_req.started_q[g] == live) &&
                     (!u_req.started_q[g] || is_real[g]));

    f_inv_counts :
    assert property (@(posedge clk) !rst_n || (u_req.life_q[g] <= {1'b0, cfg_req_timeout} +
                     SFH_GAP_LIFE_SLACK[24:0] && u_req.laps_q[g] <= cfg_retry_limit &&
                     u_req.tries_q[g] <= cfg_retry_limit && u_req.timer_q[g] <= cfg_req_timeout));

    f_inv_life :
    assert property (@(posedge clk) !rst_n || !aging ||
                     ((life != 8'd0 || laps < retries) ?
                     age_q[g] + life == timeout * (laps + 8'd1) + slack + 8'd1 :
                     age_q[g] <= timeout * (retries + 8'd1) + slack + 8'd1 + {4'd0, frozen_q[g]}));

    f_inv_attempt :
    assert property (@(posedge clk) !rst_n || !(is_real[g] && (pending[g] || offered[g])) ||
                     (u_req.started_q[g] == (u_req.tries_q[g] != '0) && (!offered[g] ||
                     m_gap_tdata[SFH_GREQ_ATTEMPT_LSB+:SFH_GREQ_ATTEMPT_W] == {4'd0, u_req.tries_q[g]})));

    f_inv_turn :
    assert property (@(posedge clk) !rst_n || !(is_real[g] && pending[g]) ||
                     {1'b0, served_q[g]} + {2'd0, turn_gap} <= 4'd3);

    f_inv_frozen :
    assert property (@(posedge clk) !rst_n || frozen_q[g] <= FREEZE_MAX[3:0]);

    f_inv_entry :
    assert property (@(posedge clk) !rst_n || entry_q[g] != 2'd3);

    f_inv_flags :
    assert property (@(posedge clk) !rst_n || ((!offered[g] || u_req.req_valid_q) &&
                     !(pending[g] && offered[g]) && !(pending[g] && u_req.run_q[g]) &&
                     !(offered[g] && u_req.run_q[g]) && (!u_req.run_q[g] || u_req.started_q[g]) &&
                     (!offered[g] || is_real[g] || !u_req.started_q[g]) &&
                     !(offered[g] && is_held[g])));
`else
    a_sched_life :
    assert property (@(posedge clk) disable iff (!rst_n) aging |-> age_q[g] <= life_bound);

    a_sched_fair :
    assert property (@(posedge clk) disable iff (!rst_n) is_real[g] && pending[g] |-> served_q[g] <= 3'd3);

    a_sched_due :
    assert property (@(posedge clk) disable iff (!rst_n) waiting |-> due_q[g] < due_bound);
`endif
  end

endmodule
