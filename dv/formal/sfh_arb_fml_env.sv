module sfh_arb_fml_env #(
    parameter int SEQ_BITS      = 3,
    parameter int SEQ_LIMIT     = 8,
    parameter int MSG_MAX       = 2,
    parameter int SESSIONS      = 2,
    parameter int READY_WITHIN  = 0,
    parameter int ACCEPT_WITHIN = 0
) (
    input logic clk,

    input logic [SEQ_BITS+16:0] a_free,
    input logic [SEQ_BITS+16:0] b_free,
    input logic [SEQ_BITS+16:0] r_free,
    input logic                 frm_ready,
    input logic                 m_gap_tready,
    input logic                 sweep_done,
    input logic [          1:0] cfg_bwait_free,
    input logic [          2:0] cfg_timeout_free,
    input logic [          1:0] cfg_retry_free,

    output logic        rst_n,
    output logic [15:0] cfg_bwait,
    output logic [23:0] cfg_req_timeout,
    output logic [ 3:0] cfg_retry_limit,

    output logic         frm_valid,
    output logic         frm_marker,
    output logic         frm_first,
    output logic         frm_last,
    output logic [127:0] frm_data,
    output logic [ 63:0] frm_first_seq,
    output logic [ 15:0] frm_count,
    output logic [184:0] frm_keep,
    output logic [159:0] m_gap_tdata,
    output logic         m_gap_tvalid,

    output logic [63:0] expected,
    output logic [63:0] session,
    output logic        session_valid,
    output logic        dispatch,
    output logic        dispatch_session,
    output logic        session_change,
    output logic        frame_end,
    output logic        frame_end_good,
    output logic        ctx_cut,

    output logic [  7:0] gap_state,
    output logic [255:0] gap_first,
    output logic [255:0] gap_end,
    output logic         gap_expire,
    output logic [  1:0] held_id,
    output logic         report_take,
    output logic [  1:0] report_id,
    output logic [  1:0] report_state,
    output logic [ 63:0] report_first,
    output logic [ 47:0] report_count,
    output logic         req_accept,
    output logic [  3:0] offered,
    output logic         split_any,
    output logic [  1:0] split_parent,
    output logic [  1:0] split_child
);

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  assign rst_n = !init_q;

  // configuration, constant after reset
  logic [1:0] bwait_q;
  logic [2:0] timeout_q;
  logic [1:0] retry_q;

  always_ff @(posedge clk) begin
    bwait_q   <= cfg_bwait_free;
    timeout_q <= cfg_timeout_free;
    retry_q   <= cfg_retry_free;
  end

  always_comb begin
    assume (cfg_timeout_free != 3'd0);
    if (!init_q) begin
      assume (cfg_bwait_free == bwait_q);
      assume (cfg_timeout_free == timeout_q);
      assume (cfg_retry_free == retry_q);
    end
  end

  assign cfg_bwait = {14'd0, cfg_bwait_free};
  assign cfg_req_timeout = {21'd0, cfg_timeout_free};
  assign cfg_retry_limit = {2'd0, cfg_retry_free};

  // sweep done rises once
  logic sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_q <= 1'b0;
    else sweep_q <= sweep_done;
  end

  always_comb begin
    if (rst_n && sweep_q) assume (sweep_done);
  end

  // ingress heads
  localparam int LINES = 3;

  logic [LINES-1:0] hd_pop;
  logic [LINES-1:0] hd_valid;
  logic [LINES-1:0] hd_snapshot;
  logic [LINES-1:0][63:0] hd_session;
  logic [LINES-1:0][63:0] hd_first;
  logic [LINES-1:0][15:0] hd_count;
  logic [LINES-1:0][10:0] hd_bytes;
  logic [LINES-1:0][8:0] hd_start;
  logic [LINES-1:0][6:0] hd_avail;
  logic [LINES-1:0] hd_done;
  logic [LINES-1:0] hd_good;

  wire [LINES-1:0][SEQ_BITS+16:0] line_free = {r_free, b_free, a_free};

  for (genvar l = 0; l < LINES; l++) begin : g_head
    wire [SEQ_BITS+16:0] f = line_free[l];

    sfh_arb_fml_head #(
        .SEQ_BITS (SEQ_BITS),
        .SEQ_LIMIT(SEQ_LIMIT),
        .MSG_MAX  (MSG_MAX),
        .SNAP_OK  (l == 2)
    ) u_head (
        .clk          (clk),
        .rst_n        (rst_n),
        .pop          (hd_pop[l]),
        .free_valid   (f[0]),
        .free_snapshot(f[1]),
        .free_session (f[3:2]),
        .free_count   (f[5:4]),
        .free_bytes   (f[11:6]),
        .free_avail   (f[13:12]),
        .free_done    (f[14]),
        .free_good    (f[15]),
        .free_first   (f[SEQ_BITS+15:16]),
        .hd_valid     (hd_valid[l]),
        .hd_snapshot  (hd_snapshot[l]),
        .hd_session   (hd_session[l]),
        .hd_first     (hd_first[l]),
        .hd_count     (hd_count[l]),
        .hd_bytes     (hd_bytes[l]),
        .hd_start     (hd_start[l]),
        .hd_avail     (hd_avail[l]),
        .hd_done      (hd_done[l]),
        .hd_good      (hd_good[l])
    );

    always_comb begin
      if (rst_n && hd_valid[l]) assume (hd_session[l] < SESSIONS);
    end
  end

  // message path stalls end within READY_WITHIN cycles
  logic [7:0] stall_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= 8'd0;
    else if (frm_ready) stall_q <= 8'd0;
    else stall_q <= stall_q + 8'd1;
  end

  always_comb begin
    if (READY_WITHIN != 0 && rst_n) assume (frm_ready || stall_q < READY_WITHIN - 1);
  end

  // the gap-request sink accepts within ACCEPT_WITHIN cycles
  logic [7:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_q <= 8'd0;
    else if (!m_gap_tvalid || m_gap_tready) wait_q <= 8'd0;
    else wait_q <= wait_q + 8'd1;
  end

  always_comb begin
    if (ACCEPT_WITHIN != 0 && rst_n && m_gap_tvalid) begin
      assume (m_gap_tready || wait_q < ACCEPT_WITHIN - 1);
    end
  end

  // the controller takes every frame end and lost report in the cycle after its issue
  logic [1:0] taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= 2'd0;
    else taken_q <= {u_arb.evt_lost, u_arb.issue_end};
  end

  // design under proof
  logic [4:0] frm_bytes;
  logic [1:0] frm_line;

  sfh_arb u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .a_hd_valid       (hd_valid[0]),
      .a_hd_snapshot    (hd_snapshot[0]),
      .a_hd_session     (hd_session[0]),
      .a_hd_first       (hd_first[0]),
      .a_hd_count       (hd_count[0]),
      .a_hd_bytes       (hd_bytes[0]),
      .a_hd_start       (hd_start[0]),
      .a_hd_avail       (hd_avail[0]),
      .a_hd_done        (hd_done[0]),
      .a_hd_good        (hd_good[0]),
      .a_hd_pop         (hd_pop[0]),
      .a_rd_en          (),
      .a_rd_addr        (),
      .a_rd_data        (128'd0),
      .b_hd_valid       (hd_valid[1]),
      .b_hd_snapshot    (hd_snapshot[1]),
      .b_hd_session     (hd_session[1]),
      .b_hd_first       (hd_first[1]),
      .b_hd_count       (hd_count[1]),
      .b_hd_bytes       (hd_bytes[1]),
      .b_hd_start       (hd_start[1]),
      .b_hd_avail       (hd_avail[1]),
      .b_hd_done        (hd_done[1]),
      .b_hd_good        (hd_good[1]),
      .b_hd_pop         (hd_pop[1]),
      .b_rd_en          (),
      .b_rd_addr        (),
      .b_rd_data        (128'd0),
      .r_hd_valid       (hd_valid[2]),
      .r_hd_snapshot    (hd_snapshot[2]),
      .r_hd_session     (hd_session[2]),
      .r_hd_first       (hd_first[2]),
      .r_hd_count       (hd_count[2]),
      .r_hd_bytes       (hd_bytes[2]),
      .r_hd_start       (hd_start[2]),
      .r_hd_avail       (hd_avail[2]),
      .r_hd_done        (hd_done[2]),
      .r_hd_good        (hd_good[2]),
      .r_hd_pop         (hd_pop[2]),
      .r_rd_en          (),
      .r_rd_addr        (),
      .r_rd_data        (128'd0),
      .frm_valid        (frm_valid),
      .frm_ready        (frm_ready),
      .frm_marker       (frm_marker),
      .frm_first        (frm_first),
      .frm_last         (frm_last),
      .frm_data         (frm_data),
      .frm_bytes        (frm_bytes),
      .frm_line         (frm_line),
      .frm_first_seq    (frm_first_seq),
      .frm_count        (frm_count),
      .frm_keep         (frm_keep),
      .m_gap_tdata      (m_gap_tdata),
      .m_gap_tvalid     (m_gap_tvalid),
      .m_gap_tready     (m_gap_tready),
      .cfg_enable       (1'b1),
      .cfg_bwait        (cfg_bwait),
      .cfg_req_timeout  (cfg_req_timeout),
      .cfg_retry_limit  (cfg_retry_limit),
      .sweep_done       (sweep_done),
      .spc_commit       (64'd0),
      .spc_walks_pending(1'b0),
      .spc_walk_low     (64'd0),
      .spc_taken        (taken_q),
      .gap_active       (),
      .arb_expected     (expected),
      .arb_session      (session),
      .arb_session_valid(session_valid),
      .arb_open_gaps    (),
      .arb_lost_first   (),
      .arb_lost_last    (),
      .line_evt         (),
      .block_evt        ()
  );

  // internal events the bookkeeping follows
  assign dispatch = u_arb.d_dispatch;
  assign dispatch_session = u_arb.d_dispatch && u_arb.d_session;
  assign session_change = u_arb.session_change;
  assign frame_end = u_arb.issue_end;
  assign frame_end_good = u_arb.end_good;
  assign ctx_cut = u_arb.ctx_cut;

  assign gap_state = u_arb.gap_state;
  assign gap_first = u_arb.gap_first;
  assign gap_end = u_arb.gap_end;
  assign gap_expire = u_arb.gap_expire;
  assign held_id = u_arb.u_gaps.held_id;
  assign report_take = u_arb.report_take;
  assign report_id = u_arb.report_id;
  assign report_state = u_arb.report_state;
  assign report_first = u_arb.report_first;
  assign report_count = u_arb.report_count;
  assign req_accept = u_arb.u_gaps.u_req.req_accept;
  assign offered = u_arb.u_gaps.u_req.offered_q;
  assign split_any = u_arb.u_gaps.split_any;
  assign split_parent = u_arb.u_gaps.split_parent;
  assign split_child = u_arb.u_gaps.free_id;

endmodule
