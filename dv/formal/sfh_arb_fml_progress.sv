module sfh_arb_fml_progress #(
    parameter int SEQ_BITS      = 3,
    parameter int READY_WITHIN  = 2,
    parameter int ACCEPT_WITHIN = 2,
    parameter int FILL_HOLD     = 8
) (
    input logic                 clk,
    input logic [SEQ_BITS+16:0] a_free,
    input logic [SEQ_BITS+16:0] b_free,
    input logic [SEQ_BITS+16:0] r_free,
    input logic                 frm_ready,
    input logic                 m_gap_tready,
    input logic                 sweep_done,
    input logic [          1:0] cfg_bwait_free,
    input logic [          2:0] cfg_timeout_free,
    input logic [          1:0] cfg_retry_free
);

  `include "sfh_params.vh"

  logic rst_n;
  logic [23:0] cfg_req_timeout;
  logic [3:0] cfg_retry_limit;
  logic [7:0] gap_state;
  logic req_accept;
  logic [3:0] offered;
  logic split_any;
  logic [1:0] split_parent;
  logic [1:0] split_child;

  sfh_arb_fml_env #(
      .SEQ_BITS     (SEQ_BITS),
      .SEQ_LIMIT    (1 << SEQ_BITS),
      .SESSIONS     (1),
      .READY_WITHIN (READY_WITHIN),
      .ACCEPT_WITHIN(ACCEPT_WITHIN)
  ) u_env (
      .clk             (clk),
      .a_free          (a_free),
      .b_free          (b_free),
      .r_free          (r_free),
      .frm_ready       (frm_ready),
      .m_gap_tready    (m_gap_tready),
      .sweep_done      (sweep_done),
      .cfg_bwait_free  (cfg_bwait_free),
      .cfg_timeout_free(cfg_timeout_free),
      .cfg_retry_free  (cfg_retry_free),
      .rst_n           (rst_n),
      .cfg_bwait       (),
      .cfg_req_timeout (cfg_req_timeout),
      .cfg_retry_limit (cfg_retry_limit),
      .frm_valid       (),
      .frm_marker      (),
      .frm_first       (),
      .frm_last        (),
      .frm_data        (),
      .frm_first_seq   (),
      .frm_count       (),
      .frm_keep        (),
      .m_gap_tdata     (),
      .m_gap_tvalid    (),
      .expected        (),
      .session         (),
      .session_valid   (),
      .dispatch        (),
      .dispatch_session(),
      .session_change  (),
      .frame_end       (),
      .frame_end_good  (),
      .ctx_cut         (),
      .gap_state       (gap_state),
      .gap_first       (),
      .gap_end         (),
      .gap_expire      (),
      .held_id         (),
      .report_take     (),
      .report_id       (),
      .report_state    (),
      .report_first    (),
      .report_count    (),
      .req_accept      (req_accept),
      .offered         (offered),
      .split_any       (split_any),
      .split_parent    (split_parent),
      .split_child     (split_child)
  );

  // cycles since the first accepted request of the gap, and since the latest one
  logic [SFH_NUM_GAPS-1:0] run_q;
  logic [SFH_NUM_GAPS-1:0][7:0] age_q;
  logic [SFH_NUM_GAPS-1:0][7:0] attempt_q;

  wire [SFH_NUM_GAPS-1:0] accepted = req_accept ? offered : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      age_q <= '0;
      attempt_q <= '0;
    end else begin
      for (int g = 0; g < SFH_NUM_GAPS; g++) begin
        run_q[g] <= gap_state[g*2+:2] == SFH_GAP_REAL && (run_q[g] || accepted[g]);
        age_q[g] <= !run_q[g] ? 8'd1 : (age_q[g] == 8'hff ? age_q[g] : age_q[g] + 8'd1);
        attempt_q[g] <= accepted[g] ? 8'd1 :
            (attempt_q[g] == 8'hff ? attempt_q[g] : attempt_q[g] + 8'd1);
      end

      // the upper part of a split carries on the parent gap
      if (split_any) begin
        run_q[split_child] <= run_q[split_parent] || accepted[split_parent];
        age_q[split_child] <= run_q[split_parent] ? age_q[split_parent] + 8'd1 : 8'd1;
        attempt_q[split_child] <= accepted[split_parent] ? 8'd1 : attempt_q[split_parent] + 8'd1;
      end
    end
  end

  // the life limit of the arbiter lies inside the specification's bound, and a fill frame in
  // flight holds the timeout for at most FILL_HOLD cycles
  wire [7:0] timeout = cfg_req_timeout[7:0];
  wire [7:0] gap_bound = timeout * ({4'd0, cfg_retry_limit} + 8'd1) + 8'd64;
  wire [7:0] life_bound = timeout * ({4'd0, cfg_retry_limit} + 8'd1) +
      SFH_GAP_LIFE_SLACK[7:0] + 8'd1 + FILL_HOLD[7:0];
  wire [7:0] attempt_bound = timeout + 8'd1 + FILL_HOLD[7:0] + 8'd5 * ACCEPT_WITHIN[7:0] + 8'd4;

  // scenarios the bounded run must reach
  c_progress_retry :
  cover property (@(posedge clk) rst_n && |(accepted & run_q));

  c_progress_lost :
  cover property (@(posedge clk) rst_n && |run_q && cfg_retry_limit != 4'd0 &&
                  gap_state[1:0] == SFH_GAP_LOST);

  // a retry accepted later than timeout + 3 cycles had to wait for the request register
  logic [SFH_NUM_GAPS-1:0] waited;

  c_progress_wait :
  cover property (@(posedge clk) rst_n && |waited);

  for (genvar g = 0; g < SFH_NUM_GAPS; g++) begin : g_entry
    wire live = gap_state[g*2+:2] == SFH_GAP_REAL && run_q[g];
    assign waited[g] = live && accepted[g] && attempt_q[g] > timeout + 8'd3;

`ifdef FORMAL
    f_progress_gap :
    assert property (@(posedge clk) !rst_n || !live || age_q[g] <= gap_bound);

    f_progress_life :
    assert property (@(posedge clk) !rst_n || !live || age_q[g] <= life_bound);

    f_progress_attempt :
    assert property (@(posedge clk) !rst_n || !live || attempt_q[g] <= attempt_bound);
`else
    a_progress_gap :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> age_q[g] <= gap_bound);

    a_progress_life :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> age_q[g] <= life_bound);

    a_progress_attempt :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> attempt_q[g] <= attempt_bound);
`endif
  end

endmodule
