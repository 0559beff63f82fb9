module sfh_spc_mirror (
    clk,
    rst_n,
    s1_seq,
    s1_end_q,
    s1_next_q,
    s1_back_q,
    mk_seq,
    mk_gap,
    mk_gap_state,
    mk_count,
    mk_low,
    cut_set,
    cut_first,
    frame_end,
    gap_set,
    session,
    lost_mark,
    make_stale,
    commit_lost,
    commit_inc,
    commit_end,
    scan_inc,
    scan_to_fill,
    scan_end,
    scan_behind,
    scan_back,
    restore,
    row_we,
    rows_due_set,
    message_take,
    message_wait,
    lag_any,
    ctx_busy,
    ctx_low,
    expected_q,
    gap_open_q,
    any_gap,
    other_gap_open,
    oldest_q,
    gap_first,
    mirror_new_q,
    commit_q,
    scan_q,
    scan_to_q,
    restore_low_q,
    scanning_q,
    frame_between,
    scan_hold,
    verdict_seq,
    bad_first_q,
    bad_count_q,
    c_step_q,
    s_step_q,
    moved_q,
    t_moved_q,
    raise_q,
    first_q,
    spc_walks_pending,
    spc_walk_low,
    spc_taken
);

  `include "sfh_params.vh"

  input wire clk, rst_n;
  input wire [SFH_SEQ_W-1:0] s1_seq, s1_end_q, s1_next_q, s1_back_q, mk_seq;
  input wire [SFH_GAP_ID_W-1:0] mk_gap;
  input wire [SFH_GAP_STATE_W-1:0] mk_gap_state;
  input wire [SFH_COUNT_W-1:0] mk_count;
  input wire [SFH_FV_W-1:0] mk_low;
  input wire cut_set, cut_first, frame_end, gap_set, session, lost_mark, make_stale, commit_lost,
      commit_inc, commit_end, scan_inc, scan_to_fill, scan_end, scan_behind, scan_back, restore,
      row_we, rows_due_set, message_take, message_wait, lag_any, ctx_busy;
  input wire [SFH_SEQ_W-1:0] ctx_low;
  output reg [SFH_SEQ_W-1:0] expected_q;
  output reg [SFH_NUM_GAPS-1:0] gap_open_q;
  output wire any_gap, other_gap_open;
  output reg [SFH_SEQ_W-1:0] oldest_q;
  output wire [SFH_NUM_GAPS*SFH_SEQ_W-1:0] gap_first;
  output reg mirror_new_q;
  output reg [SFH_SEQ_W-1:0] commit_q, scan_q;
  output wire [SFH_SEQ_W-1:0] scan_to_q;
  output reg [SFH_SEQ_W-1:0] restore_low_q;
  output reg scanning_q;
  output wire frame_between, scan_hold;
  output wire [SFH_SEQ_W-1:0] verdict_seq;
  output wire [SFH_SLOT_W-1:0] bad_first_q;
  output wire [SFH_COUNT_W-1:0] bad_count_q;
  output reg c_step_q, s_step_q, moved_q, t_moved_q, raise_q, first_q;
  output wire spc_walks_pending;
  output wire [SFH_SEQ_W-1:0] spc_walk_low;
  output wire [SFH_TAKEN_W-1:0] spc_taken;

  localparam [SFH_SEQ_W-1:0] ONE = 1;

  integer g;

  reg [SFH_SEQ_W-1:0] gap_first_q[0:SFH_NUM_GAPS-1];
  reg session_based_q;
  reg [SFH_SEQ_W-1:0] cut_first_q;
  reg cut_first_seen_q;

  assign any_gap = |gap_open_q;
  assign other_gap_open = |(gap_open_q & ~(4'b0001 << mk_gap));

  // The oldest open gap is found by comparing every first sequence with every other at once. The
  // ones above no other open gap are ORed, which is exact because equal values OR to themselves.
  integer h;
  reg [SFH_NUM_GAPS-1:0] gap_lowest;
  reg [SFH_SEQ_W-1:0] oldest_c;

  always @(*) begin
    oldest_c = {SFH_SEQ_W{1'b0}};
    for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
      gap_lowest[g] = gap_open_q[g];
      for (h = 0; h < SFH_NUM_GAPS; h = h + 1) begin
        if (h != g && gap_open_q[h] && gap_first_q[h] < gap_first_q[g]) begin
          gap_lowest[g] = 1'b0;
        end
      end
      oldest_c = oldest_c | ({SFH_SEQ_W{gap_lowest[g]}} & gap_first_q[g]);
    end
    if (!any_gap) begin
      oldest_c = {SFH_SEQ_W{1'b1}};
    end
  end

  genvar gf;
  generate
    for (gf = 0; gf < SFH_NUM_GAPS; gf = gf + 1) begin : g_first
      assign gap_first[gf*SFH_SEQ_W+:SFH_SEQ_W] = gap_first_q[gf];
    end
  endgenerate

  // a saturated count understates a long interval, which lies below expected
  wire [SFH_SEQ_W-1:0] lost_end = (&mk_low[SFH_MK_SPAN_W-1:0] && expected_q > s1_end_q) ? expected_q :
      s1_end_q;

  // the mirror of expected is zero until the first frame ends, so the verdict takes the frame's
  // first message. A bad frame that failed before its first message was read sends none, and then
  // the mirror is used, which an earlier frame has set.
  assign verdict_seq = cut_first_seen_q ? cut_first_q : expected_q;

  // commit point and sequence mirror
`ifndef SFH_NO_SPEC
  reg [1:0] walk_new_q;
  reg [SFH_SEQ_W-1:0] walk_low_q;
  reg walks_quiet_q;
  wire walks_pending = !walks_quiet_q && (lag_any || ctx_busy || (|walk_new_q));
`else
  wire walks_pending = scanning_q;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {SFH_SEQ_W{1'b0}};
      gap_open_q <= {SFH_NUM_GAPS{1'b0}};
      for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
        gap_first_q[g] <= {SFH_SEQ_W{1'b0}};
      end
      oldest_q <= {SFH_SEQ_W{1'b1}};
      mirror_new_q <= 1'b0;
      commit_q <= {SFH_SEQ_W{1'b0}};
      scanning_q <= 1'b0;
      cut_first_q <= {SFH_SEQ_W{1'b0}};
      cut_first_seen_q <= 1'b0;
      scan_q <= {SFH_SEQ_W{1'b0}};
      restore_low_q <= {SFH_SEQ_W{1'b0}};
      session_based_q <= 1'b0;
      c_step_q <= 1'b0;
      s_step_q <= 1'b0;
      moved_q <= 1'b0;
      t_moved_q <= 1'b0;
      raise_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      oldest_q <= oldest_c;

      // how C, the scan pointer, T and the restore bound move, for the offsets
      c_step_q <= commit_inc && !session && !commit_lost;
      s_step_q <= !session && !make_stale && !(restore && scan_back) &&
          (scan_inc || (commit_inc && !scan_behind));
      moved_q <= session || lost_mark || commit_lost || make_stale || commit_end ||
          (restore && scan_back) || (!any_gap && !scanning_q &&
          (expected_q != commit_q || expected_q != scan_q));
`ifndef SFH_NO_SPEC
      t_moved_q <= scan_to_fill || restore;
`else
      t_moved_q <= frame_end || gap_set || session || rows_due_set;
`endif
      raise_q <= row_we && session_based_q;
      first_q <= row_we && !session_based_q;
      mirror_new_q <= gap_set || session;

      // first message of the cut-through frame
      if (cut_first) begin
        cut_first_q <= s1_seq;
        cut_first_seen_q <= 1'b1;
      end
      if (frame_end) begin
        expected_q <= mk_seq;
        cut_first_seen_q <= 1'b0;
      end

      // A gap that leaves B-wait moves expected to its end in the arbiter with no frame behind it,
      // for instance when the window limit drops every frame beyond, so the mirror takes that end.
      // A gap declared lost as it leaves B-wait is seen here only as lost.
      if (gap_set && (mk_gap_state == SFH_GAP_REAL || mk_gap_state == SFH_GAP_LOST) &&
          s1_end_q > expected_q) begin
        expected_q <= s1_end_q;
      end

      if (gap_set) begin
        for (g = 0; g < SFH_NUM_GAPS; g = g + 1) begin
          if (mk_gap == g[SFH_GAP_ID_W-1:0]) begin
            gap_open_q[g]  <= mk_gap_state == SFH_GAP_REAL;
            gap_first_q[g] <= mk_seq;
          end
        end
        if (mk_gap_state != SFH_GAP_REAL && !other_gap_open) begin
          scanning_q <= 1'b1;
        end
      end

      if (restore) begin
        scanning_q <= 1'b1;
      end

      if (session) begin
        expected_q <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        gap_open_q <= {SFH_NUM_GAPS{1'b0}};
        commit_q   <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        scanning_q <= 1'b0;
      end else if (commit_lost) begin
        if (s1_end_q > commit_q) begin
          commit_q <= s1_end_q;
        end
      end else if (commit_inc) begin
        commit_q <= commit_q + ONE;
      end else if (commit_end) begin
        commit_q   <= expected_q;
        scanning_q <= 1'b0;
      end else if (!any_gap && !scanning_q) begin
        commit_q <= expected_q;
      end

      // scan pointer, equal to C unless a restore moved it back
      if (session) begin
        scan_q <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
      end else if (make_stale) begin
        scan_q <= (commit_lost && s1_end_q > commit_q) ? s1_end_q : commit_q;
      end else if (restore && scan_back) begin
        scan_q <= s1_next_q;
      end else if (scan_inc) begin
        scan_q <= scan_q + ONE;
      end else if (commit_inc && !scan_behind) begin
        scan_q <= commit_q + ONE;
      end else if (commit_end || (!any_gap && !scanning_q)) begin
        scan_q <= expected_q;
      end

      // lowest N+1 a snapshot may have: past every lost interval and every overwritten row
      if (session) begin
        restore_low_q   <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        session_based_q <= 1'b1;
      end else if (lost_mark) begin
        if (lost_end > restore_low_q) begin
          restore_low_q <= lost_end;
        end
      end else if (row_we && !session_based_q) begin
        restore_low_q   <= s1_seq;
        session_based_q <= 1'b1;
      end else if (row_we && s1_back_q > restore_low_q) begin
        restore_low_q <= s1_back_q;
      end
    end
  end

  assign spc_walks_pending = walks_pending;

  // frame ends and lost reports taken, told once the window base shows them
  // A lost report is told only when C no longer jumps because of it, which is once the scan it
  // started has ended and no walk is starting, unless a gap is still open or the scan has rows
  // left to read. The arbiter then drops a frame only against a base that is not about to rise.
  localparam integer LOST_PEND_W = 3;
  localparam [LOST_PEND_W-1:0] LOST_PEND_ONE = 1;

  reg [1:0] end_taken_q;
  reg [LOST_PEND_W-1:0] lost_pend_q;
  reg lost_taken_q;
  wire scan_rows_left = (scan_q < commit_q) || (scan_to_q > scan_q);
  wire base_settled = any_gap || (!scanning_q && !walks_pending) || scan_rows_left;
  wire lost_tell = base_settled && (lost_pend_q != {LOST_PEND_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_taken_q  <= 2'd0;
      lost_pend_q  <= {LOST_PEND_W{1'b0}};
      lost_taken_q <= 1'b0;
    end else begin
      end_taken_q <= {end_taken_q[0], frame_end};
      lost_pend_q  <= lost_pend_q + (lost_mark ? LOST_PEND_ONE : {LOST_PEND_W{1'b0}}) -
          (lost_tell ? LOST_PEND_ONE : {LOST_PEND_W{1'b0}});
      lost_taken_q <= lost_tell;
    end
  end

  assign spc_taken[SFH_TAKEN_END]  = end_taken_q[1];
  assign spc_taken[SFH_TAKEN_LOST] = lost_taken_q;

`ifndef SFH_NO_SPEC
  // scan end, span of the cut-through frame and the walk bound
  reg [SFH_SEQ_W-1:0] scan_to_r;
  reg cut_active_q;
  reg [SFH_SLOT_W-1:0] bad_first_r;
  reg [SFH_COUNT_W-1:0] bad_count_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_to_r <= {SFH_SEQ_W{1'b0}};
      cut_active_q <= 1'b0;
      bad_first_r <= {SFH_SLOT_W{1'b0}};
      bad_count_r <= {SFH_COUNT_W{1'b0}};
      walk_new_q <= 2'd0;
      walk_low_q <= {SFH_SEQ_W{1'b0}};
      walks_quiet_q <= 1'b0;
    end else begin
      walk_new_q <= {walk_new_q[0], scan_end};

      // Only a scan end makes a symbol lagging, so after a lost interval or a session no walk is
      // pending until the next one. This masks the lagging summary and the picks still in flight,
      // which start contexts that read no row.
      if (make_stale) begin
        walk_new_q <= 2'd0;
        walks_quiet_q <= 1'b1;
      end else if (scan_end) begin
        walks_quiet_q <= 1'b0;
      end

      if (cut_set) begin
        cut_active_q <= 1'b1;
      end
      if (frame_end) begin
        cut_active_q <= 1'b0;
        bad_first_r  <= verdict_seq[SFH_SLOT_W-1:0];
        bad_count_r  <= mk_count;
      end

      if (scan_to_fill && s1_next_q > scan_to_r) begin
        scan_to_r <= s1_next_q;
      end
      if (restore && expected_q > scan_to_r) begin
        scan_to_r <= expected_q;
      end

      // every symbol is stale after a loss, so no stored row is read again
      if (lost_mark) begin
        scan_to_r <= commit_q;
      end
      if (session) begin
        scan_to_r <= {{(SFH_SEQ_W - SFH_FV_W) {1'b0}}, mk_low};
        cut_active_q <= 1'b0;
      end

      if (scan_end && !walks_pending) begin
        walk_low_q <= commit_q;
      end
    end
  end

  assign scan_to_q = scan_to_r;
  assign bad_first_q = bad_first_r;
  assign bad_count_q = bad_count_r;
  assign frame_between = !cut_active_q;
  assign scan_hold = 1'b0;

  wire [SFH_SEQ_W-1:0] walk_low = !walks_pending ? commit_q : (ctx_busy && ctx_low < walk_low_q) ?
      ctx_low : walk_low_q;
  assign spc_walk_low = (scan_q < walk_low) ? scan_q : walk_low;

  wire unused_item = &{1'b0, message_take, message_wait, rows_due_set};
`else
  // scan limit after the last gap
  // The scan runs to expected only while a poisoned or restoring symbol has rows logged for it. A
  // lost gap or a session leaves every symbol stale, so its scan ends at once and C reaches
  // expected, rather than holding the window base at the scan pointer over rows nothing will read.
  reg rows_due_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_due_q <= 1'b0;
    end else if (rows_due_set) begin
      rows_due_q <= 1'b1;
    end else if (make_stale || scan_end) begin
      rows_due_q <= 1'b0;
    end
  end

  assign scan_to_q = rows_due_q ? expected_q : scan_q;
  assign bad_first_q = {SFH_SLOT_W{1'b0}};
  assign bad_count_q = {SFH_COUNT_W{1'b0}};
  assign spc_walk_low = scan_q;

  // A scan that has to end between frames could chase expected for ever under a busy symbol, so
  // the next frame's first item is held once the scan is near expected. The distance is taken one
  // cycle late and counts as near in the cycle after expected or the scan pointer jumped.
  localparam [SFH_SEQ_W-1:0] SCAN_HOLD = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_SCAN_HOLD[31:0]};

  reg frame_open_q;
  reg near_q;
  reg near_fresh_q;
  wire [SFH_SEQ_W-1:0] scan_distance = scan_to_q - scan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      near_q <= 1'b0;
      near_fresh_q <= 1'b0;
    end else begin
      if (frame_end) begin
        frame_open_q <= 1'b0;
      end else if (message_take) begin
        frame_open_q <= 1'b1;
      end
      near_q <= scan_distance <= SCAN_HOLD;
      near_fresh_q <= !(frame_end || session || make_stale || restore || commit_end || rows_due_set);
    end
  end

  assign frame_between = !frame_open_q;
  assign scan_hold = message_wait && scanning_q && !any_gap && !frame_open_q &&
      (near_q || !near_fresh_q);

  wire unused_walk = &{1'b0, cut_set, scan_to_fill, lag_any, ctx_busy, ctx_low, mk_count};
`endif

endmodule
