module sfh_arb_fml_progress #(
    parameter int SEQ_BITS     = 3,
    parameter int SESSIONS     = 2,
    parameter int READY_WITHIN = 2,
    parameter int FREEZE_MAX   = 8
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
  logic req_accept;
  logic [3:0] offered;

  sfh_arb_fml_env #(
      .SEQ_BITS     (SEQ_BITS),
      .SEQ_LIMIT    (1 << SEQ_BITS),
      .SESSIONS     (SESSIONS),
      .READY_WITHIN (READY_WITHIN),
      .ACCEPT_WITHIN(0)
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
      .cfg_req_timeout (),
      .cfg_retry_limit (),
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
      .gap_state       (),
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
      .split_any       (),
      .split_parent    (),
      .split_child     ()
  );

  // scheduler inputs as the gap table drives them
  wire [SFH_NUM_GAPS-1:0] is_real = u_env.u_arb.u_gaps.u_req.is_real;
  wire [SFH_NUM_GAPS-1:0] is_held = u_env.u_arb.u_gaps.is_held;
  wire [SFH_NUM_GAPS-1:0] is_free = u_env.u_arb.u_gaps.is_free;
  wire [SFH_NUM_GAPS-1:0] alloc = u_env.u_arb.u_gaps.u_req.alloc;
  wire [SFH_NUM_GAPS-1:0] start = u_env.u_arb.u_gaps.u_req.start;
  wire [SFH_NUM_GAPS-1:0] stop = u_env.u_arb.u_gaps.u_req.stop;
  wire [SFH_NUM_GAPS-1:0] give_up = u_env.u_arb.u_gaps.u_req.give_up;
  wire [SFH_NUM_GAPS-1:0] freeze = u_env.u_arb.u_gaps.u_req.freeze;
  wire split = u_env.u_arb.u_gaps.u_req.split;
  wire [1:0] split_parent = u_env.u_arb.u_gaps.u_req.split_parent;
  wire [1:0] split_child = u_env.u_arb.u_gaps.u_req.split_child;
  wire [SFH_NUM_GAPS-1:0] split_source = u_env.u_arb.u_gaps.split_src;

  // a held entry freed without a request is the one move the scheduler sees no input for
  wire [SFH_NUM_GAPS-1:0] dropped = is_held & ~start &
      {SFH_NUM_GAPS{u_env.u_arb.u_gaps.held_close || u_env.u_arb.u_gaps.kill_all}};

  // consecutive cycles of freeze, carried into the upper part of a split
  logic [SFH_NUM_GAPS-1:0][3:0] frozen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) frozen_q <= '0;
    else begin
      for (int g = 0; g < SFH_NUM_GAPS; g++) begin
        frozen_q[g] <= freeze[g] ? (frozen_q[g] == 4'hf ? frozen_q[g] : frozen_q[g] + 4'd1) : 4'd0;
      end
      if (split)
        frozen_q[split_child] <= freeze[split_parent] ? frozen_q[split_parent] + 4'd1 : 4'd0;
    end
  end

  wire [SFH_NUM_GAPS-1:0] accepted = req_accept ? offered : '0;

  // scenarios the bounded run must reach
  c_progress_retry :
  cover property (@(posedge clk) rst_n && |(accepted & u_env.u_arb.u_gaps.u_req.started_q));

  c_progress_split :
  cover property (@(posedge clk) rst_n && split && u_env.u_arb.u_gaps.u_req.started_q[split_parent]);

  c_progress_give_up :
  cover property (@(posedge clk) rst_n && |give_up);

  c_progress_dropped :
  cover property (@(posedge clk) rst_n && |dropped);

  c_progress_freeze_run :
  cover property (@(posedge clk) rst_n && |(freeze & {frozen_q[3] >= 4'd4, frozen_q[2] >= 4'd4,
                  frozen_q[1] >= 4'd4, frozen_q[0] >= 4'd4}));

`ifdef FORMAL
  f_progress_alloc :
  assert property (@(posedge clk) !rst_n || ((alloc & ~is_free) == '0 && (alloc & (alloc - 4'd1)) == '0));

  f_progress_start :
  assert property (@(posedge clk) !rst_n || (start & ~is_held) == '0);

  f_progress_stop :
  assert property (@(posedge clk) !rst_n || ((stop & ~is_real) == '0 && (give_up & ~stop) == '0));

  f_progress_split :
  assert property (@(posedge clk) !rst_n || !split || ((split_source & (split_source - 4'd1)) == '0 &&
                   is_real[split_parent] && !stop[split_parent] && is_free[split_child] && !alloc[split_child]));
`else
  a_progress_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc & ~is_free) == '0 && (alloc & (alloc - 4'd1)) == '0);

  a_progress_start :
  assert property (@(posedge clk) disable iff (!rst_n) (start & ~is_held) == '0);

  a_progress_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (stop & ~is_real) == '0 && (give_up & ~stop) == '0);

  a_progress_split :
  assert property (@(posedge clk) disable iff (!rst_n) split |-> (split_source & (split_source - 4'd1)) == '0 &&
                   is_real[split_parent] && !stop[split_parent] && is_free[split_child] && !alloc[split_child]);
`endif

  for (genvar g = 0; g < SFH_NUM_GAPS; g++) begin : g_entry
`ifdef FORMAL
    f_progress_freeze :
    assert property (@(posedge clk) !rst_n || !freeze[g] || frozen_q[g] < FREEZE_MAX[3:0]);
`else
    a_progress_freeze :
    assert property (@(posedge clk) disable iff (!rst_n) freeze[g] |-> frozen_q[g] < FREEZE_MAX[3:0]);
`endif
  end

endmodule
