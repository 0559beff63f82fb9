module sfh_arb_fml_lost #(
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
  localparam int SEQ_W = SEQ_BITS + 2;
  localparam int NARROW = SEQ_W - 1;

  logic rst_n;
  logic [184:0] frm_keep;
  logic [63:0] frm_first_seq;
  logic [63:0] expected;
  logic dispatch;
  logic dispatch_session;
  logic session_change;
  logic frame_end;
  logic frame_end_good;
  logic [7:0] gap_state;
  logic [255:0] gap_first;
  logic [255:0] gap_end;
  logic report_take;
  logic [1:0] report_id;
  logic [1:0] report_state;
  logic [63:0] report_first;
  logic [47:0] report_count;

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
      .expected        (expected),
      .session         (),
      .session_valid   (),
      .dispatch        (dispatch),
      .dispatch_session(dispatch_session),
      .session_change  (session_change),
      .frame_end       (frame_end),
      .frame_end_good  (frame_end_good),
      .ctx_cut         (),
      .gap_state       (gap_state),
      .gap_first       (gap_first),
      .gap_end         (gap_end),
      .gap_expire      (),
      .held_id         (),
      .report_take     (report_take),
      .report_id       (report_id),
      .report_state    (report_state),
      .report_first    (report_first),
      .report_count    (report_count),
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

  // entries left over from the previous session are reported lost after the change
  logic [SFH_NUM_GAPS-1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      for (int g = 0; g < SFH_NUM_GAPS; g++) begin
        stale_q[g] <= gap_state[g*2+:2] != SFH_GAP_FREE && (session_change || stale_q[g]);
      end
    end
  end

  wire lost_take = report_take && report_state == SFH_GAP_LOST && !stale_q[report_id];

  logic [SEQ_W-1:0] origin;
  logic origin_valid;
  logic [SLOTS-1:0][SEQ_W-1:0] slot_seq;
  logic [SLOTS-1:0][1:0] slot_count;
  logic [SLOTS-1:0] slot_lost;

  sfh_arb_fml_ledger #(
      .SLOTS(SLOTS),
      .SEQ_W(SEQ_W)
  ) u_ledger (
      .clk          (clk),
      .rst_n        (rst_n),
      .frame_new    (frame_new_q),
      .frame_session(frame_session_q),
      .frm_first_seq(frm_first_seq),
      .frm_keep     (frm_keep),
      .rollback     (frame_end && !frame_end_good),
      .lost_take    (lost_take),
      .lost_first   (report_first),
      .lost_count   (report_count),
      .origin       (origin),
      .origin_valid (origin_valid),
      .slot_seq     (slot_seq),
      .slot_count   (slot_count),
      .slot_lost    (slot_lost),
      .frame_inside ()
  );

  // every number below expected is forwarded once, open or reported lost
  logic [SLOTS-1:0] slot_open;
  logic [SFH_NUM_GAPS-1:0][63:0] open_first;
  logic [SFH_NUM_GAPS-1:0][63:0] open_end;
  logic [SFH_NUM_GAPS-1:0] open_narrow;

  always_comb begin
    for (int g = 0; g < SFH_NUM_GAPS; g++) begin
      open_first[g]  = gap_first[g*64+:64];
      open_end[g]    = gap_end[g*64+:64];
      open_narrow[g] = gap_state[g*2+:2] == SFH_GAP_FREE ||
          (open_first[g][63:NARROW] == '0 && open_end[g][63:NARROW] == '0);
    end
    for (int i = 0; i < SLOTS; i++) begin
      slot_open[i] = 1'b0;
      for (int g = 0; g < SFH_NUM_GAPS; g++) begin
        if (gap_state[g*2+:2] != SFH_GAP_FREE && !stale_q[g] && slot_seq[i] >= open_first[g][SEQ_W-1:0] &&
            slot_seq[i] < open_end[g][SEQ_W-1:0]) begin
          slot_open[i] = 1'b1;
        end
      end
    end
  end

  // the ledger compares in SEQ_W bits, so every number read here must fit
  wire narrow = expected[63:NARROW] == '0 && &open_narrow;

`ifdef FORMAL
  f_lost_narrow :
  assert property (@(posedge clk) !rst_n || narrow);
`else
  a_lost_narrow :
  assert property (@(posedge clk) disable iff (!rst_n) narrow);
`endif

  // scenarios the bounded run must reach
  c_lost_reported :
  cover property (@(posedge clk) rst_n && lost_take);

  c_lost_filled :
  cover property (@(posedge clk) rst_n && frame_new_q && frm_keep[SFH_KIV_CLASS_LSB+:SFH_CLASS_W] == SFH_CLASS_FILL &&
                  frm_keep[SFH_KIV_LO_LSB+:16] < frm_keep[SFH_KIV_HI_LSB+:16]);

  c_lost_session :
  cover property (@(posedge clk) rst_n && session_change);

  // a number that only its lost report accounts for
  logic [SLOTS-1:0] slot_due;

  c_lost_only :
  cover property (@(posedge clk) rst_n && |(slot_due & slot_lost & ~slot_open));

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    wire due = origin_valid && slot_seq[i] < expected[SEQ_W-1:0];
    wire accounted = slot_count[i] == 2'd1 || slot_lost[i] || slot_open[i];

    assign slot_due[i] = due;

`ifdef FORMAL
    f_lost_none :
    assert property (@(posedge clk) !rst_n || !due || accounted);
`else
    a_lost_none :
    assert property (@(posedge clk) disable iff (!rst_n) due |-> accounted);
`endif
  end

endmodule
