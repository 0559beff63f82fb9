module sfh_arb_fml_order #(
    parameter int SEQ_BITS = 3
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

  localparam int BEYOND_LSB = (SFH_KEEP_INTERVALS - 1) * SFH_KEEP_IV_W;

  logic rst_n;
  logic [184:0] frm_keep;
  logic [63:0] frm_first_seq;
  logic [63:0] expected;
  logic dispatch;
  logic dispatch_session;
  logic frame_end;
  logic frame_end_good;

  sfh_arb_fml_env #(
      .SEQ_BITS (SEQ_BITS),
      .SEQ_LIMIT(1 << SEQ_BITS),
      .SESSIONS (3)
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
      .frm_first_seq   (frm_first_seq),
      .frm_count       (),
      .frm_keep        (frm_keep),
      .m_gap_tdata     (),
      .m_gap_tvalid    (),
      .expected        (expected),
      .session         (),
      .session_valid   (),
      .dispatch        (dispatch),
      .dispatch_session(dispatch_session),
      .session_change  (),
      .frame_end       (frame_end),
      .frame_end_good  (frame_end_good),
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
      .req_accept      (),
      .offered         (),
      .split_any       (),
      .split_parent    (),
      .split_child     ()
  );

  // the frame dispatched last cycle is on frm_keep now
  logic frame_new_q;
  logic frame_session_q;
  logic [63:0] expected_before_q;
  logic rollback_prev_q;
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_new_q <= 1'b0;
      frame_session_q <= 1'b0;
      expected_before_q <= 64'd0;
      rollback_prev_q <= 1'b0;
      past_valid_q <= 1'b0;
    end else begin
      frame_new_q <= dispatch;
      frame_session_q <= dispatch_session;
      expected_before_q <= expected;
      rollback_prev_q <= frame_end && !frame_end_good;
      past_valid_q <= 1'b1;
    end
  end

  wire [15:0] beyond_lo = frm_keep[BEYOND_LSB+SFH_KIV_LO_LSB+:SFH_MSG_INDEX_W];
  wire [15:0] beyond_hi = frm_keep[BEYOND_LSB+SFH_KIV_HI_LSB+:SFH_MSG_INDEX_W];
  wire [2:0] beyond_class = frm_keep[BEYOND_LSB+SFH_KIV_CLASS_LSB+:SFH_CLASS_W];
  wire in_order_class = beyond_class == SFH_CLASS_PROV || beyond_class == SFH_CLASS_LIVE ||
      beyond_class == SFH_CLASS_POST;
  wire [63:0] beyond_first = frm_first_seq + {48'd0, beyond_lo};
  wire in_order_frame = frame_new_q && in_order_class && beyond_lo < beyond_hi;
  wire checked_frame = in_order_frame && !frame_session_q;

  logic rolled_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rolled_back_q <= 1'b0;
    else if (frame_end && !frame_end_good) rolled_back_q <= 1'b1;
  end

  // first sequence number of the last in-order frame that was not voided
  logic [63:0] last_first_q;
  logic last_valid_q;
  logic [63:0] undo_first_q;
  logic undo_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_first_q <= 64'd0;
      last_valid_q <= 1'b0;
      undo_first_q <= 64'd0;
      undo_valid_q <= 1'b0;
    end else if (in_order_frame) begin
      last_first_q <= beyond_first;
      last_valid_q <= 1'b1;
      undo_first_q <= frame_session_q ? beyond_first : last_first_q;
      undo_valid_q <= frame_session_q || last_valid_q;
    end else if (frame_end && !frame_end_good) begin
      last_first_q <= undo_first_q;
      last_valid_q <= undo_valid_q;
    end
  end

  // scenarios the bounded run must reach
  c_order_second :
  cover property (@(posedge clk) rst_n && checked_frame && last_valid_q);

  c_order_rollback :
  cover property (@(posedge clk) rst_n && frame_end && !frame_end_good);

  c_order_after_rollback :
  cover property (@(posedge clk) rst_n && checked_frame && rolled_back_q);

`ifdef FORMAL
  f_order_at_expected :
  assert property (@(posedge clk) !rst_n || !checked_frame || beyond_first == expected_before_q);

  f_order_rising :
  assert property (@(posedge clk) !rst_n || !checked_frame || !last_valid_q ||
                   beyond_first > last_first_q);

  f_order_expected_forward :
  assert property (@(posedge clk) !rst_n || !past_valid_q || rollback_prev_q || frame_session_q ||
                   expected >= expected_before_q);
`else
  a_order_at_expected :
  assert property (@(posedge clk) disable iff (!rst_n) checked_frame |-> beyond_first == expected_before_q);

  a_order_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_frame && last_valid_q |-> beyond_first > last_first_q);

  a_order_expected_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    past_valid_q && !rollback_prev_q && !frame_session_q |-> expected >= expected_before_q);
`endif

endmodule
