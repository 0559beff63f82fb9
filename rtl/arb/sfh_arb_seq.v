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
    lost_open,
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
    sel_first_max,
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
    spc_walks_pending,
    spc_taken,
    decide,
    held_close_now,
    expire_now,
    expire_lost,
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
    spc_wait,
    walk_hold,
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
  input wire lost_open;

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
  input wire sel_first_max;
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
  input wire spc_walks_pending;
  input wire [SFH_TAKEN_W-1:0] spc_taken;

  output wire decide;
  output wire held_close_now;
  output wire expire_now;
  output wire expire_lost;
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
  output wire spc_wait;
  output wire walk_hold;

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

  // idle actions ahead of any frame decision
  // No frame is decided while B-wait has ended, even while its end waits for the window base.
  wire expire_due;

  assign held_close_now = idle && held_open && (expected_q >= held_end);
  assign expire_due = idle && held_open && !held_close_now && held_expired;
  assign dropped_passed = dropped_valid_q && (expected_q >= dropped_end_q);
  assign dropped_open_now = idle && dropped_valid_q && !dropped_passed && !held_open && free_avail;

  assign decide = idle && sel_valid && sweep_done && !held_close_now && !expire_due &&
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

  // window limit
  //
  // The controller's base reaches the limit through two registers. A base the controller cannot
  // show yet is held here instead: the first number of a new session from the dispatch of its first
  // frame, and N + 1 from the dispatch of a snapshot frame, each until the controller has taken that
  // frame. A frame over the limit waits while a hold is on or a lost report has not yet shown on the
  // base, so that it is dropped only against a base that has caught up with what went ahead of it.
  localparam integer FLY_W = 8;
  localparam [FLY_W-1:0] FLY_ONE = 1;
  localparam [FLY_W-1:0] FLY_ZERO = 0;
  localparam integer LOST_FLY_W = 4;
  localparam [LOST_FLY_W-1:0] LOST_FLY_ONE = 1;
  localparam [LOST_FLY_W-1:0] LOST_FLY_ZERO = 0;
  localparam [SFH_SEQ_W:0] SNAP_REACH = {1'b0, WINDOW} + 1;

  reg [SFH_TAKEN_W-1:0] taken_q;
  reg [FLY_W-1:0] fly_q;
  reg [FLY_W-1:0] snap_wait_q;
  reg [FLY_W-1:0] sess_wait_q;
  reg [LOST_FLY_W-1:0] lost_fly_q;
  reg [SFH_SEQ_W-1:0] snap_lim_q;
  reg [SFH_SEQ_W-1:0] sess_lim_q;
  reg [SFH_SEQ_W-1:0] spc_base_q;
  reg [SFH_SEQ_W-1:0] spc_lim_q;

  wire end_taken = taken_q[SFH_TAKEN_END];
  wire lost_taken = taken_q[SFH_TAKEN_LOST];
  wire [FLY_W-1:0] fly_next = fly_q + (d_dispatch ? FLY_ONE : FLY_ZERO) -
      (end_taken ? FLY_ONE : FLY_ZERO);

  wire snap_on = snap_wait_q != FLY_ZERO;
  wire sess_on = sess_wait_q != FLY_ZERO;
  wire snap_keep = snap_on && !(end_taken && snap_wait_q == FLY_ONE);
  wire snap_take = d_dispatch && d_snap && session_valid_q && !sel_first_max;
  wire sess_take = d_dispatch && d_session;

  // limits past 2^64 saturate
  wire [SFH_SEQ_W:0] snap_sum = {1'b0, sel_first} + SNAP_REACH;
  wire [SFH_SEQ_W:0] sess_sum = {1'b0, sel_first} + {1'b0, WINDOW};
  wire [SFH_SEQ_W:0] spc_sum = {1'b0, spc_base_q} + {1'b0, WINDOW};
  wire [SFH_SEQ_W-1:0] snap_lim_new = snap_sum[SFH_SEQ_W] ? {SFH_SEQ_W{1'b1}} :
      snap_sum[SFH_SEQ_W-1:0];
  wire [SFH_SEQ_W-1:0] sess_lim_new = sess_sum[SFH_SEQ_W] ? {SFH_SEQ_W{1'b1}} :
      sess_sum[SFH_SEQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= {SFH_TAKEN_W{1'b0}};
      fly_q <= FLY_ZERO;
      snap_wait_q <= FLY_ZERO;
      sess_wait_q <= FLY_ZERO;
      lost_fly_q <= LOST_FLY_ZERO;
      snap_lim_q <= {SFH_SEQ_W{1'b0}};
      sess_lim_q <= {SFH_SEQ_W{1'b0}};
    end else begin
      taken_q <= spc_taken;
      fly_q <= fly_next;
      lost_fly_q <= lost_fly_q + (evt_lost ? LOST_FLY_ONE : LOST_FLY_ZERO) -
          (lost_taken ? LOST_FLY_ONE : LOST_FLY_ZERO);

      if (snap_on && end_taken) begin
        snap_wait_q <= snap_wait_q - FLY_ONE;
      end
      if (sess_on && end_taken) begin
        sess_wait_q <= sess_wait_q - FLY_ONE;
      end

      // a later snapshot frame is taken later, and the lowest N + 1 held stays
      if (snap_take) begin
        snap_wait_q <= fly_next;
        if (!snap_keep || snap_lim_new < snap_lim_q) begin
          snap_lim_q <= snap_lim_new;
        end
      end

      // a session change makes every symbol stale, so a snapshot hold of the old session ends
      if (sess_take) begin
        sess_wait_q <= fly_next;
        sess_lim_q  <= sess_lim_new;
        snap_wait_q <= FLY_ZERO;
      end
    end
  end

  wire walk_below = spc_walk_low < spc_commit;

  always @(posedge clk) begin
    spc_base_q <= walk_below ? spc_walk_low : spc_commit;
    spc_lim_q  <= spc_sum[SFH_SEQ_W] ? {SFH_SEQ_W{1'b1}} : spc_sum[SFH_SEQ_W-1:0];
  end

  // controller still to catch up, and the scan or walk hold
  //
  // The controller has applied everything sent ahead once no frame is in flight and, with no real
  // gap open, C has reached expected. Until then the fill of the last gap may still start a scan
  // or walks that hold the base, so the wait is read beside the hold from the same cycle. While
  // the hold is on the frame is dropped rather than kept waiting, because a scan without
  // speculation can last for most of the window.
  reg fly_wait_q;
  reg catch_up_q;
  reg walk_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_wait_q  <= 1'b0;
      catch_up_q  <= 1'b0;
      walk_hold_q <= 1'b0;
    end else begin
      fly_wait_q  <= d_dispatch || (fly_q != FLY_ZERO);
      catch_up_q  <= !real_open && (spc_commit != expected_q);
      walk_hold_q <= spc_walks_pending || walk_below;
    end
  end

  assign walk_hold = walk_hold_q;

  wire [SFH_SEQ_W-1:0] base_lim = sess_on ? sess_lim_q : spc_lim_q;

  assign spc_lim = (snap_on && snap_lim_q < base_lim) ? snap_lim_q : base_lim;
  assign spc_wait = snap_on || sess_on || (lost_fly_q != LOST_FLY_ZERO) || fly_wait_q ||
      (catch_up_q && !walk_hold_q);

  // end of B-wait
  //
  // A held gap whose end lies above the window limit waits for the base to catch up, and is then
  // declared lost while a scan or a walk holds the base below C, because a walk counts its rows
  // back from expected. A held entry keeps the end it was opened with, so held_end_q is a copy of
  // it taken at the open, which keeps the gap table's entry multiplexer off this compare. The
  // compare takes the end the entry has in the next cycle, so it is valid in the first cycle after
  // the gap opens.
  reg [SFH_SEQ_W-1:0] held_end_q;
  reg held_over_q;

  wire open_over = sel_first > spc_lim;
  wire dropped_over = dropped_end_q > spc_lim;
  wire held_over = held_end_q > spc_lim;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_end_q  <= {SFH_SEQ_W{1'b0}};
      held_over_q <= 1'b0;
    end else if (d_open) begin
      held_end_q  <= sel_first;
      held_over_q <= open_over;
    end else if (dropped_open_now) begin
      held_end_q  <= dropped_end_q;
      held_over_q <= dropped_over;
    end else begin
      held_over_q <= held_over;
    end
  end

  assign expire_now  = expire_due && !(held_over_q && (spc_wait || lost_open));
  assign expire_lost = expire_now && held_over_q && walk_hold_q;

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
      block_evt_q[SFH_BC_WINDOW] <= d_kill || expire_lost;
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

endmodule
