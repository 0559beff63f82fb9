module sfh_arb_seq (
    clk,
    rst_n,
    idle,
    sel_valid,
    sweep_done,
    held_open,
    held_end,
    held_expired,
    free_avail,
    real_open,
    issue_end,
    end_good,
    ctx_rollback,
    issue_session,
    d_dispatch,
    d_session,
    d_snap,
    d_open,
    d_no_entry,
    d_kill,
    d_duplicate,
    d_retired,
    d_dropped,
    d_late,
    has_beyond,
    split_blocked,
    sel_dropped_gt,
    sel_line,
    sel_session,
    sel_first,
    sel_fend,
    pop,
    evt_requests,
    evt_retries,
    evt_lost,
    spc_commit,
    spc_walk_low,
    decide,
    held_close_now,
    expire_now,
    dropped_passed,
    dropped_open_now,
    session_change,
    lost_push_ext,
    lost_ext_last,
    expected,
    session,
    session_valid,
    retired,
    retired_valid,
    dropped_end,
    force_verified,
    session_first,
    session_mark,
    spc_lim,
    walk_lim,
    line_evt,
    block_evt,
    gap_active
);

  `include "sfh_params.vh"

  input wire clk;
  input wire rst_n;

  input wire idle;
  input wire sel_valid;
  input wire sweep_done;
  input wire held_open;
  input wire [SFH_SEQ_W-1:0] held_end;
  input wire held_expired;
  input wire free_avail;
  input wire real_open;

  input wire issue_end;
  input wire end_good;
  input wire [SFH_SEQ_W-1:0] ctx_rollback;
  input wire issue_session;

  input wire d_dispatch;
  input wire d_session;
  input wire d_snap;
  input wire d_open;
  input wire d_no_entry;
  input wire d_kill;
  input wire d_duplicate;
  input wire d_retired;
  input wire d_dropped;
  input wire d_late;
  input wire has_beyond;
  input wire split_blocked;

  input wire sel_dropped_gt;
  input wire [SFH_LINE_W-1:0] sel_line;
  input wire [SFH_SESSION_W-1:0] sel_session;
  input wire [SFH_SEQ_W-1:0] sel_first;
  input wire [SFH_SEQ_W-1:0] sel_fend;
  input wire [SFH_NUM_LINES-1:0] pop;

  input wire evt_requests;
  input wire evt_retries;
  input wire evt_lost;

  input wire [SFH_SEQ_W-1:0] spc_commit;
  input wire [SFH_SEQ_W-1:0] spc_walk_low;

  output wire decide;
  output wire held_close_now;
  output wire expire_now;
  output wire dropped_passed;
  output wire dropped_open_now;
  output wire session_change;
  output wire lost_push_ext;
  output wire [SFH_SEQ_W-1:0] lost_ext_last;

  output wire [SFH_SEQ_W-1:0] expected;
  output wire [SFH_SESSION_W-1:0] session;
  output wire session_valid;
  output wire [SFH_NUM_LOST_KEPT*SFH_SESSION_W-1:0] retired;
  output wire [SFH_NUM_LOST_KEPT-1:0] retired_valid;
  output wire [SFH_SEQ_W-1:0] dropped_end;
  output wire [SFH_NUM_LINES-1:0] force_verified;
  output wire [SFH_FV_W-1:0] session_first;
  output wire session_mark;
  output wire [SFH_SEQ_W-1:0] spc_lim;
  output wire [SFH_SEQ_W-1:0] walk_lim;

  output wire [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt;
  output wire [SFH_BLOCK_CNT-1:0] block_evt;
  output wire gap_active;

  localparam [SFH_SEQ_W-1:0] WINDOW = {{(SFH_SEQ_W - 32) {1'b0}}, SFH_REPLAY_DEPTH};
  localparam [SFH_SEQ_W-1:0] ONE = 1;

  reg [SFH_SEQ_W-1:0] expected_q;
  reg [SFH_SESSION_W-1:0] session_q;
  reg session_valid_q;
  reg [SFH_NUM_LOST_KEPT*SFH_SESSION_W-1:0] retired_q;
  reg [SFH_NUM_LOST_KEPT-1:0] retired_valid_q;
  reg dropped_valid_q;
  reg [SFH_SEQ_W-1:0] dropped_end_q;
  reg [SFH_NUM_LINES-1:0] force_q;
  reg session_mark_q;
  reg [SFH_SEQ_W-1:0] session_first_q;
  reg [SFH_SEQ_W-1:0] spc_base_q;
  reg [SFH_SEQ_W-1:0] spc_lim_q;
  reg [SFH_SEQ_W-1:0] walk_lim_q;

  // idle actions ahead of any frame decision
  assign held_close_now = idle && held_open && (expected_q >= held_end);
  assign expire_now = idle && held_open && !held_close_now && held_expired;
  assign dropped_passed = dropped_valid_q && (expected_q >= dropped_end_q);
  assign dropped_open_now = idle && dropped_valid_q && !dropped_passed && !held_open && free_avail;

  assign decide = idle && sel_valid && sweep_done && !held_close_now && !expire_now &&
      !dropped_open_now;

  assign session_change = d_dispatch && d_session && session_valid_q;

  // everything before the first message of a new session is one lost interval
  assign lost_push_ext = issue_session && (session_first_q != {SFH_SEQ_W{1'b0}});
  assign lost_ext_last = session_first_q - ONE;

  // sequence state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= {SFH_SEQ_W{1'b0}};
      session_q <= {SFH_SESSION_W{1'b0}};
      session_valid_q <= 1'b0;
      retired_q <= {(SFH_NUM_LOST_KEPT * SFH_SESSION_W) {1'b0}};
      retired_valid_q <= {SFH_NUM_LOST_KEPT{1'b0}};
      dropped_valid_q <= 1'b0;
      dropped_end_q <= {SFH_SEQ_W{1'b0}};
      force_q <= {SFH_NUM_LINES{1'b0}};
      session_mark_q <= 1'b0;
      session_first_q <= {SFH_SEQ_W{1'b0}};
    end else begin
      if (expire_now) begin
        expected_q <= held_end;
      end
      if (issue_end && !end_good) begin
        expected_q <= ctx_rollback;
      end
      if (d_dispatch && (d_session || (!d_snap && has_beyond))) begin
        expected_q <= sel_fend;
      end

      if (dropped_passed) begin
        dropped_valid_q <= 1'b0;
      end
      if (d_no_entry && !split_blocked) begin
        dropped_valid_q <= 1'b1;
        if (!dropped_valid_q || dropped_passed || sel_dropped_gt) begin
          dropped_end_q <= sel_fend;
        end
      end

      force_q <= force_q & ~pop;
      if (d_kill) begin
        force_q[sel_line] <= 1'b1;
      end

      if (issue_session) begin
        session_mark_q <= 1'b0;
      end

      if (d_dispatch && d_session) begin
        session_q <= sel_session;
        session_valid_q <= 1'b1;
        session_first_q <= sel_first;
        if (session_valid_q) begin
          retired_q <= {retired_q[(SFH_NUM_LOST_KEPT-1)*SFH_SESSION_W-1:0], session_q};
          retired_valid_q <= {retired_valid_q[SFH_NUM_LOST_KEPT-2:0], 1'b1};
          session_mark_q <= 1'b1;
          dropped_valid_q <= 1'b0;
        end
      end
    end
  end

  // snapshot hold on the window base
  //
  // A restore moves the scan pointer back to N + 1 only when its record reaches the speculation
  // controller, after the frames behind the snapshot frame have been decided here. From the
  // dispatch of a snapshot frame the base is therefore held at N + 1 until the controller shows a
  // base at or below it once for every snapshot frame held, or has committed past the expected
  // value of the last one, or a lost interval or session change has made every symbol stale.
  localparam integer SNAP_PEND_W = 4;
  localparam [SNAP_PEND_W-1:0] SNAP_PEND_MAX = {SNAP_PEND_W{1'b1}};
  localparam [SNAP_PEND_W-1:0] SNAP_PEND_ONE = 1;
  localparam [SNAP_PEND_W-1:0] SNAP_PEND_ZERO = 0;

  reg snap_hold_q;
  reg snap_fresh_q;
  reg [SFH_SEQ_W-1:0] snap_base_q;
  reg [SFH_SEQ_W-1:0] snap_mark_q;
  reg [SNAP_PEND_W-1:0] snap_pend_q;
  reg snap_above_q;
  reg snap_passed_q;
  reg [SFH_SEQ_W-1:0] base_q;

  wire snap_take = d_dispatch && d_snap && session_valid_q && !session_change;
  wire snap_dip = snap_hold_q && snap_above_q && (spc_base_q <= snap_base_q);
  wire snap_last_dip = snap_dip && (snap_pend_q == SNAP_PEND_ONE);
  wire snap_release = session_change || evt_lost || snap_passed_q || snap_last_dip;

  // A fresh hold is dropped a cycle later when N + 1 wrapped or lies below expected minus the
  // window, because such a record is late and a hold there would starve the lines.
  wire snap_cancel = snap_fresh_q && ((snap_base_q == {SFH_SEQ_W{1'b0}}) ||
      (snap_base_q + WINDOW < expected_q));

  wire snap_keep = snap_hold_q && !snap_release && !snap_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_hold_q   <= 1'b0;
      snap_fresh_q  <= 1'b0;
      snap_base_q   <= {SFH_SEQ_W{1'b0}};
      snap_mark_q   <= {SFH_SEQ_W{1'b0}};
      snap_pend_q   <= SNAP_PEND_ZERO;
      snap_above_q  <= 1'b0;
      snap_passed_q <= 1'b0;
    end else begin
      snap_fresh_q  <= snap_take && !snap_keep;
      snap_passed_q <= snap_hold_q && (spc_commit > snap_mark_q);

      if (snap_hold_q && spc_base_q > snap_base_q) begin
        snap_above_q <= 1'b1;
      end
      if (snap_dip) begin
        snap_above_q <= 1'b0;
        snap_pend_q  <= snap_pend_q - SNAP_PEND_ONE;
      end

      if (snap_release || snap_cancel) begin
        snap_hold_q   <= 1'b0;
        snap_pend_q   <= SNAP_PEND_ZERO;
        snap_above_q  <= 1'b0;
        snap_passed_q <= 1'b0;
      end

      // every snapshot frame held restarts the passed check, and a full count waits for it
      if (snap_take) begin
        snap_hold_q   <= 1'b1;
        snap_mark_q   <= expected_q;
        snap_above_q  <= 1'b0;
        snap_passed_q <= 1'b0;
        if (!snap_keep || sel_first < snap_base_q) begin
          snap_base_q <= sel_first + ONE;
        end
        if (!snap_keep) begin
          snap_pend_q <= SNAP_PEND_ONE;
        end else if (snap_pend_q != SNAP_PEND_MAX && !snap_dip) begin
          snap_pend_q <= snap_pend_q + SNAP_PEND_ONE;
        end else begin
          snap_pend_q <= snap_pend_q;
        end
      end
    end
  end

  // window base, three cycles behind the speculation controller
  always @(posedge clk) begin
    spc_base_q <= (spc_walk_low < spc_commit) ? spc_walk_low : spc_commit;
    base_q <= (snap_hold_q && snap_base_q < spc_base_q) ? snap_base_q : spc_base_q;
    spc_lim_q <= base_q + WINDOW;
    walk_lim_q <= spc_base_q + WINDOW;
  end

  // counter events
  reg [SFH_NUM_LINES*SFH_LINE_CNT-1:0] line_evt_q;
  reg [SFH_BLOCK_CNT-1:0] block_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_evt_q  <= {(SFH_NUM_LINES * SFH_LINE_CNT) {1'b0}};
      block_evt_q <= {SFH_BLOCK_CNT{1'b0}};
    end else begin
      line_evt_q <= {(SFH_NUM_LINES * SFH_LINE_CNT) {1'b0}};
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_DUPLICATE] <= d_duplicate;
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_RETIRED] <= d_retired;
      line_evt_q[sel_line*SFH_LINE_CNT+SFH_LC_DROPPED] <= d_dropped;
      block_evt_q <= {SFH_BLOCK_CNT{1'b0}};
      block_evt_q[SFH_BC_GAPS] <= d_open || dropped_open_now;
      block_evt_q[SFH_BC_REQUESTS] <= evt_requests;
      block_evt_q[SFH_BC_RETRIES] <= evt_retries;
      block_evt_q[SFH_BC_LOST] <= evt_lost || lost_push_ext;
      block_evt_q[SFH_BC_LATE_FILLS] <= d_late;
      block_evt_q[SFH_BC_WINDOW] <= d_kill;
      block_evt_q[SFH_BC_NO_ENTRY] <= d_no_entry;
      block_evt_q[SFH_BC_SESSIONS] <= session_change;
    end
  end

  assign line_evt  = line_evt_q;
  assign block_evt = block_evt_q;

  // status
  reg gap_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_active_q <= 1'b0;
    end else begin
      gap_active_q <= held_open || real_open || d_open || dropped_open_now ||
          (dropped_valid_q && !dropped_passed) || (d_no_entry && !split_blocked);
    end
  end

  assign gap_active = gap_active_q;

  assign expected = expected_q;
  assign session = session_q;
  assign session_valid = session_valid_q;
  assign retired = retired_q;
  assign retired_valid = retired_valid_q;
  assign dropped_end = dropped_end_q;
  assign force_verified = force_q;
  assign session_first = session_first_q[SFH_FV_W-1:0];
  assign session_mark = session_mark_q;
  assign spc_lim = spc_lim_q;
  assign walk_lim = walk_lim_q;

endmodule
