module sfh_arb_fml_dup #(
    parameter int SEQ_BITS = 3,
    parameter int SESSIONS = 2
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

  localparam int SLOTS = 1 << SEQ_BITS;

  logic rst_n;
  logic [184:0] frm_keep;
  logic [63:0] frm_first_seq;
  logic dispatch;
  logic dispatch_session;
  logic frame_end;
  logic frame_end_good;

  sfh_arb_fml_env #(
      .SEQ_BITS (SEQ_BITS),
      .SEQ_LIMIT(SLOTS),
      .SESSIONS (SESSIONS)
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
      .expected        (),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_new_q <= 1'b0;
      frame_session_q <= 1'b0;
    end else begin
      frame_new_q <= dispatch;
      frame_session_q <= dispatch_session;
    end
  end

  logic [SLOTS-1:0][1:0] slot_count;
  logic frame_inside;

  sfh_arb_fml_ledger #(
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_BITS + 2)
  ) u_ledger (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_new    (frame_new_q),
      .frame_session(frame_session_q),
      .frm_first_seq(frm_first_seq),
      .frm_keep     (frm_keep),
      .rollback     (frame_end && !frame_end_good),
      .lost_take    (1'b0),
      .lost_first   (64'd0),
      .lost_count   (48'd0),
      .origin       (),
      .origin_valid (),
      .slot_seq     (),
      .slot_count   (slot_count),
      .slot_lost    (),
      .frame_inside (frame_inside)
  );

  // a kept number of the session is forwarded at most once, and never below its first
`ifdef FORMAL
  f_dup_inside :
  assert property (@(posedge clk) !rst_n || !frame_new_q || frame_inside);
`else
  a_dup_inside :
  assert property (@(posedge clk) disable iff (!rst_n) frame_new_q |-> frame_inside);
`endif

  // a number voided by a bad verdict is forwarded again
  logic voided_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) voided_q <= 1'b0;
    else if (frame_end && !frame_end_good) voided_q <= 1'b1;
  end

  c_dup_resent :
  cover property (@(posedge clk) rst_n && voided_q && frame_new_q && !frame_session_q);

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
`ifdef FORMAL
    f_dup_none :
    assert property (@(posedge clk) !rst_n || slot_count[i] <= 2'd1);
`else
    a_dup_none :
    assert property (@(posedge clk) disable iff (!rst_n) slot_count[i] <= 2'd1);
`endif
  end

endmodule
