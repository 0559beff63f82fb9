module sfh_arb_chk (
    input logic clk,
    input logic rst_n,

    input logic [  2:0] hd_valid,
    input logic [  2:0] hd_pop,
    input logic [  2:0] rd_en,
    input logic [  2:0] hd_done,
    input logic [  2:0] hd_good,
    input logic [191:0] hd_first,
    input logic [191:0] hd_session,
    input logic [ 47:0] hd_count,
    input logic [ 26:0] hd_start,

    input logic         frm_valid,
    input logic         frm_ready,
    input logic         frm_marker,
    input logic         frm_first,
    input logic         frm_last,
    input logic [127:0] frm_data,
    input logic [  4:0] frm_bytes,
    input logic [  1:0] frm_line,
    input logic [ 63:0] frm_first_seq,
    input logic [ 15:0] frm_count,
    input logic [184:0] frm_keep,

    input logic [159:0] m_gap_tdata,
    input logic         m_gap_tvalid,
    input logic         m_gap_tready,

    input logic [ 63:0] expected_q,
    input logic [ 63:0] session_q,
    input logic         session_valid_q,
    input logic         idle,
    input logic         ctx_cut,
    input logic         d_dispatch,
    input logic         d_cut,
    input logic         d_session,
    input logic [  1:0] sel_line,
    input logic         issue_end,
    input logic         end_good,
    input logic [  7:0] gap_state,
    input logic [255:0] gap_first,
    input logic [255:0] gap_end,
    input logic         issue_valid_q,
    input logic [  2:0] out_count,
    input logic [  6:0] idx_q,
    input logic [  6:0] ctx_avail,

    input logic [23:0] cfg_req_timeout,
    input logic [ 3:0] cfg_retry_limit,
    input logic [ 3:0] req_offered,
    input logic [ 3:0] req_pending,
    input logic [ 3:0] gap_freeze,
    input logic        split,
    input logic [ 1:0] split_parent,
    input logic [ 1:0] split_child,

    input logic        session_change,
    input logic        report_take,
    input logic [ 1:0] report_id,
    input logic [ 1:0] report_state,
    input logic [63:0] report_first,
    input logic [SFH_MK_SPAN_W-1:0] report_count
);

  `include "sfh_params.vh"

  localparam int OUT_DEPTH = 4;

  // cut-through frames in flight
  logic cut_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_open_q <= 1'b0;
    end else if (d_dispatch && d_cut) begin
      cut_open_q <= 1'b1;
    end else if (issue_end && ctx_cut) begin
      cut_open_q <= 1'b0;
    end
  end

  wire cut_busy = !idle && ctx_cut;
  wire sel_verified = hd_done[sel_line] && hd_good[sel_line];

  // previous values for the one-expression forms
  logic [63:0] expected_prev_q;
  logic [63:0] session_prev_q;
  logic session_valid_prev_q;
  logic [7:0] gap_state_prev_q;
  logic [255:0] gap_first_prev_q;
  logic [255:0] gap_end_prev_q;
  logic rollback_prev_q;
  logic session_set_prev_q;
  logic verified_session_prev_q;
  logic cut_busy_prev_q;
  logic past_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      expected_prev_q <= '0;
      session_prev_q <= '0;
      session_valid_prev_q <= 1'b0;
      gap_state_prev_q <= '0;
      gap_first_prev_q <= '0;
      gap_end_prev_q <= '0;
      rollback_prev_q <= 1'b0;
      session_set_prev_q <= 1'b0;
      verified_session_prev_q <= 1'b0;
      cut_busy_prev_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      expected_prev_q <= expected_q;
      session_prev_q <= session_q;
      session_valid_prev_q <= session_valid_q;
      gap_state_prev_q <= gap_state;
      gap_first_prev_q <= gap_first;
      gap_end_prev_q <= gap_end;
      rollback_prev_q <= issue_end && !end_good;
      session_set_prev_q <= d_dispatch && d_session;
      verified_session_prev_q <= d_dispatch && d_session && sel_verified;
      cut_busy_prev_q <= cut_busy;
    end
  end

  // keep intervals of a word
  function automatic logic keep_ordered(input logic [184:0] keep, input logic [15:0] count);
    logic ok;
    logic [15:0] lo_i, hi_i, lo_j, hi_j;
    ok = 1'b1;
    for (int i = 0; i < SFH_KEEP_INTERVALS; i++) begin
      lo_i = keep[i*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:16];
      hi_i = keep[i*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:16];
      if (lo_i > hi_i || hi_i > count) ok = 1'b0;
      for (int j = i + 1; j < SFH_KEEP_INTERVALS; j++) begin
        lo_j = keep[j*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:16];
        hi_j = keep[j*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:16];
        if (lo_i < hi_i && lo_j < hi_j && hi_i > lo_j) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic gaps_below_expected(input logic [7:0] st, input logic [255:0] first,
                                               input logic [255:0] last_end,
                                               input logic [63:0] expected);
    logic ok;
    ok = 1'b1;
    for (int g = 0; g < SFH_NUM_GAPS; g++) begin
      if (st[g*2+:2] == SFH_GAP_REAL &&
          (last_end[g*64+:64] > expected || first[g*64+:64] >= last_end[g*64+:64])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // a cut-through frame only ever reports an entry lost or frees a reported one
  function automatic logic gaps_kept(input logic [7:0] st_prev, input logic [7:0] st,
                                     input logic [255:0] first_prev, input logic [255:0] first,
                                     input logic [255:0] end_prev, input logic [255:0] last_end);
    logic ok;
    ok = 1'b1;
    for (int g = 0; g < SFH_NUM_GAPS; g++) begin
      if (st_prev[g*2+:2] == SFH_GAP_REAL && st[g*2+:2] != SFH_GAP_REAL &&
          st[g*2+:2] != SFH_GAP_LOST) begin
        ok = 1'b0;
      end
      if (st_prev[g*2+:2] == SFH_GAP_FREE && st[g*2+:2] != SFH_GAP_FREE) ok = 1'b0;
      if (st_prev[g*2+:2] == SFH_GAP_HELD && st[g*2+:2] != SFH_GAP_HELD) ok = 1'b0;
      if (st[g*2+:2] == SFH_GAP_REAL &&
          (first_prev[g*64+:64] != first[g*64+:64] || end_prev[g*64+:64] != last_end[g*64+:64])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // handshakes
  a_frm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_valid && !frm_ready |=> frm_valid && $stable(
      {frm_marker, frm_first, frm_last, frm_data, frm_bytes}
  ) && (frm_marker || $stable(
      {frm_line, frm_first_seq, frm_count, frm_keep}
  )));

  a_gap_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_gap_tvalid && !m_gap_tready |=> m_gap_tvalid && $stable(
      m_gap_tdata
  ));

  a_gap_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) m_gap_tvalid |-> m_gap_tdata[159:154] == '0);

  // ingress port rules
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (hd_pop & ~hd_valid) == '0);

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_en & ~hd_valid) == '0);

  a_read_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_en));

  for (genvar l = 0; l < SFH_NUM_LINES; l++) begin : g_line
    m_head_stable :
    assume property (@(posedge clk) disable iff (!rst_n)
      hd_valid[l] && !hd_pop[l] |=> hd_valid[l] && $stable(
        {hd_first[l*64+:64], hd_session[l*64+:64], hd_count[l*16+:16], hd_start[l*9+:9]}
    ));
  end

  // output queue
  a_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(issue_valid_q && out_count == OUT_DEPTH[2:0]));

  // frame words
  a_word_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_valid && !frm_marker |-> frm_bytes != '0 && frm_bytes <= 5'd16 &&
      (frm_last || frm_bytes == 5'd16));

  a_marker_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_valid && frm_marker |-> !frm_first && !frm_last &&
      frm_data[3:0] inside {SFH_MK_FRAME_END, SFH_MK_GAP_SET, SFH_MK_SESSION});

  // an entry in B-wait is never reported
  wire [SFH_NUM_GAPS-1:0] report_pending = sfh_arb.u_gaps.report_q;
  logic held_reported;
  logic [SFH_GAP_ID_W-1:0] held_reported_id;

  always_comb begin
    held_reported = 1'b0;
    held_reported_id = '0;
    for (int g = 0; g < SFH_NUM_GAPS; g++) begin
      if (gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_HELD && report_pending[g]) begin
        held_reported = 1'b1;
        held_reported_id = SFH_GAP_ID_W'(g);
      end
    end
  end

  a_held_unreported :
  assert property (@(posedge clk) disable iff (!rst_n) !held_reported)
  else $error("sfh_arb: gap entry %0d in B-wait has a report pending", held_reported_id);

  wire [SFH_GAP_ID_W-1:0] marker_gap = frm_data[SFH_MK_GAP_ID_LSB+:SFH_GAP_ID_W];
  wire [SFH_GAP_STATE_W-1:0] marker_gap_state = frm_data[SFH_MK_GAP_STATE_LSB+:SFH_GAP_STATE_W];

  a_gap_set_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_valid && frm_marker && frm_data[3:0] == SFH_MK_GAP_SET |-> marker_gap_state != SFH_GAP_HELD)
  else $error("sfh_arb: GAP_SET marker for gap entry %0d in B-wait", marker_gap);

  // frame boundaries on the message path
  localparam logic [1:0] FR_NONE = 2'd0;
  localparam logic [1:0] FR_OPEN = 2'd1;
  localparam logic [1:0] FR_CLOSED = 2'd2;

  logic [1:0] frame_q;
  wire frm_fire = frm_valid && frm_ready;
  wire frm_frame_end = frm_fire && frm_marker && frm_data[3:0] == SFH_MK_FRAME_END;
  wire frm_cut_bad = frm_data[SFH_MK_CUT_BIT] && !frm_data[SFH_MK_GOOD_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= FR_NONE;
    end else if (frm_fire && !frm_marker) begin
      frame_q <= frm_last ? FR_CLOSED : FR_OPEN;
    end else if (frm_frame_end) begin
      frame_q <= FR_NONE;
    end
  end

  a_frame_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_fire && !frm_marker |-> frm_first == (frame_q == FR_NONE));

  // only a bad cut-through frame may end at its FRAME_END without a last word
  a_frame_end_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    frm_frame_end |-> frame_q == FR_CLOSED || frm_cut_bad);

  // a cut-through frame ends only once every word written has been read
  a_cut_end_read_all :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_end && ctx_cut |-> idx_q >= ctx_avail);

  // ordering, concurrent forms
  a_one_cut :
  assert property (@(posedge clk) disable iff (!rst_n) d_dispatch && d_cut |-> !cut_open_q);

  a_keep_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) frm_valid && !frm_marker |-> keep_ordered(
      frm_keep, frm_count
  ));

  a_expected_forward :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      issue_end && !end_good
  ) && !$past(
      d_dispatch && d_session
  ) |-> expected_q >= $past(
      expected_q
  ));

  a_gap_below_expected :
  assert property (@(posedge clk) disable iff (!rst_n) gaps_below_expected(
      gap_state, gap_first, gap_end, expected_q
  ));

  a_session_verified :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (session_q != $past(
      session_q
  ) || session_valid_q != $past(
      session_valid_q
  )) |-> $past(
      d_dispatch && d_session && sel_verified
  ));

  a_cut_keeps_gaps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      cut_busy
  ) && cut_busy |-> gaps_kept(
      $past(gap_state), gap_state, $past(gap_first), gap_first, $past(gap_end), gap_end
  ));

  // ordering, one clocked expression each for the formal run
  f_one_cut :
  assert property (@(posedge clk) !rst_n || !(d_dispatch && d_cut && cut_open_q));

  f_keep_ordered :
  assert property (@(posedge clk) !rst_n || !frm_valid || frm_marker || keep_ordered(
      frm_keep, frm_count
  ));

  f_expected_forward :
  assert property (@(posedge clk) !rst_n || !past_valid_q || rollback_prev_q ||
                   session_set_prev_q || expected_q >= expected_prev_q);

  f_gap_below_expected :
  assert property (@(posedge clk) !rst_n || gaps_below_expected(
      gap_state, gap_first, gap_end, expected_q
  ));

  f_session_verified :
  assert property (@(posedge clk) !rst_n || !past_valid_q || verified_session_prev_q ||
                   (session_q == session_prev_q && session_valid_q == session_valid_prev_q));

  f_cut_keeps_gaps :
  assert property (@(posedge clk) !rst_n || !past_valid_q || !cut_busy_prev_q || !cut_busy ||
                   gaps_kept(
      gap_state_prev_q, gap_state, gap_first_prev_q, gap_first, gap_end_prev_q, gap_end
  ));

  // in-order frames, one cycle after their decision
  localparam int BEYOND_LSB = (SFH_KEEP_INTERVALS - 1) * SFH_KEEP_IV_W;
  logic frame_new_q, frame_session_q, last_valid_q, undo_valid_q;
  logic [63:0] expected_before_q, last_first_q, undo_first_q;
  wire [15:0] beyond_lo = frm_keep[BEYOND_LSB+SFH_KIV_LO_LSB+:16];
  wire [15:0] beyond_hi = frm_keep[BEYOND_LSB+SFH_KIV_HI_LSB+:16];
  wire [2:0] beyond_class = frm_keep[BEYOND_LSB+SFH_KIV_CLASS_LSB+:3];
  wire [63:0] beyond_first = frm_first_seq + {48'd0, beyond_lo};
  wire in_order_frame = frame_new_q && beyond_lo < beyond_hi &&
      (beyond_class == SFH_CLASS_PROV || beyond_class == SFH_CLASS_LIVE || beyond_class == SFH_CLASS_POST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_new_q <= 1'b0;
      frame_session_q <= 1'b0;
      expected_before_q <= '0;
      last_first_q <= '0;
      last_valid_q <= 1'b0;
      undo_first_q <= '0;
      undo_valid_q <= 1'b0;
    end else begin
      frame_new_q <= d_dispatch;
      frame_session_q <= d_dispatch && d_session;
      expected_before_q <= expected_q;
      if (in_order_frame) begin
        last_first_q <= beyond_first;
        last_valid_q <= 1'b1;
        undo_first_q <= frame_session_q ? beyond_first : last_first_q;
        undo_valid_q <= frame_session_q || last_valid_q;
      end else if (issue_end && !end_good) begin
        last_first_q <= undo_first_q;
        last_valid_q <= undo_valid_q;
      end
    end
  end

  a_order_at_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_order_frame && !frame_session_q |-> beyond_first == expected_before_q);
  a_order_rising :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_order_frame && !frame_session_q && last_valid_q |-> beyond_first > last_first_q);

  // gap life from the end of b-wait, counted again from the acceptance of the first request, and
  // loads seen by a waiting entry
  localparam int N = SFH_NUM_GAPS;

  wire req_accept = m_gap_tvalid && m_gap_tready;
  wire first_request = m_gap_tdata[SFH_GREQ_ATTEMPT_LSB+:SFH_GREQ_ATTEMPT_W] == '0;
  wire [N-1:0] accepted = req_accept ? req_offered : '0;
  wire [N-1:0] restart = first_request ? accepted : '0;
  wire [N-1:0] is_real_now;
  logic [N-1:0][31:0] age_q;
  logic [N-1:0][31:0] hold_q;
  logic [N-1:0][2:0] served_q;
  logic [N-1:0][23:0] timeout_q;

  for (genvar g = 0; g < N; g++) begin : g_real
    assign is_real_now[g] = gap_state[g*2+:2] == SFH_GAP_REAL;
  end

  // loads of the request register, to count what a waiting entry waits behind
  logic req_valid_prev_q;
  wire req_load = m_gap_tvalid && !req_valid_prev_q;
  wire [1:0] load_id = m_gap_tdata[SFH_GREQ_GAP_LSB+:SFH_GAP_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_prev_q <= 1'b0;
      age_q <= '0;
      hold_q <= '0;
      served_q <= '0;
      timeout_q <= '0;
    end else begin
      req_valid_prev_q <= m_gap_tvalid && !m_gap_tready;
      for (int g = 0; g < N; g++) begin
        age_q[g] <= !is_real_now[g] || restart[g] ? 32'd1 : age_q[g] + 32'd1;
        hold_q[g] <= gap_freeze[g] && is_real_now[g] ? hold_q[g] + 32'd1 : 32'd0;
        // A request keeps the timeout it was accepted with, and a later lap of the life loads the
        // register again, so the bound takes the highest REQ_TIMEOUT seen since the life started.
        if (!is_real_now[g] || restart[g] || cfg_req_timeout > timeout_q[g])
          timeout_q[g] <= cfg_req_timeout;
        if (!(is_real_now[g] && req_pending[g])) served_q[g] <= '0;
        else if (req_load && load_id != g[1:0] && served_q[g] != 3'd7) served_q[g] <= served_q[g] + 3'd1;
      end
      // the upper part of a split is still inside the fill frame that split it
      if (split) begin
        age_q[split_child] <= restart[split_parent] ? 32'd1 : age_q[split_parent] + 32'd1;
        hold_q[split_child] <= gap_freeze[split_parent] ? hold_q[split_parent] + 32'd1 : 32'd0;
        served_q[split_child] <= '0;
        timeout_q[split_child] <= !restart[split_parent] && timeout_q[split_parent] > cfg_req_timeout ?
            timeout_q[split_parent] : cfg_req_timeout;
      end
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_progress
    wire live = is_real_now[g];
    wire [31:0] life_limit = {8'd0, timeout_q[g]} * ({28'd0, cfg_retry_limit} + 32'd1) +
        SFH_GAP_LIFE_SLACK + 32'd1;

    // the life limit of the arbiter, inside the specification's REQ_TIMEOUT x (RETRY_LIMIT + 1) + 64,
    // held off only while a fill frame of the gap is in flight
    a_progress_life :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> age_q[g] <= life_limit + hold_q[g]);

    // round robin, a waiting entry sees at most one load of every other entry
    a_request_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
      is_real_now[g] && req_pending[g] |-> served_q[g] <= 3'd3);
  end


  // sequence ledger of the current session at full width, the concurrent form of the lost and
  // duplicate proofs: forwarded and lost intervals are kept as merged lists
  typedef struct packed {
    logic [63:0] lo;
    logic [63:0] hi;
  } span_t;

  span_t fwd_list[$];
  span_t lost_list[$];
  span_t frame_list[$];

  function automatic bit span_overlaps(ref span_t list[$], input logic [63:0] lo, input logic [63:0] hi);
    foreach (list[i]) begin
      if (list[i].lo < hi && lo < list[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void span_add(ref span_t list[$], input logic [63:0] lo, input logic [63:0] hi);
    span_t merged[$];
    span_t cur;
    cur.lo = lo;
    cur.hi = hi;
    foreach (list[i]) begin
      if (list[i].hi < cur.lo || list[i].lo > cur.hi) begin
        merged.push_back(list[i]);
      end else begin
        if (list[i].lo < cur.lo) cur.lo = list[i].lo;
        if (list[i].hi > cur.hi) cur.hi = list[i].hi;
      end
    end
    merged.push_back(cur);
    merged.sort() with (item.lo);
    list = merged;
  endfunction

  function automatic void span_remove(ref span_t list[$], input logic [63:0] lo, input logic [63:0] hi);
    span_t kept[$];
    span_t part;
    foreach (list[i]) begin
      if (list[i].hi <= lo || list[i].lo >= hi) begin
        kept.push_back(list[i]);
      end else begin
        if (list[i].lo < lo) begin
          part.lo = list[i].lo;
          part.hi = lo;
          kept.push_back(part);
        end
        if (list[i].hi > hi) begin
          part.lo = hi;
          part.hi = list[i].hi;
          kept.push_back(part);
        end
      end
    end
    list = kept;
  endfunction

  logic [63:0] origin_q;
  logic origin_valid_q;
  logic [N-1:0] stale_q;
  logic dup_hit_q;
  logic outside_hit_q;
  logic hole_hit_q;
  logic [63:0] hole_seq_q;

  wire rollback = issue_end && !end_good;
  wire lost_take = report_take && report_state == SFH_GAP_LOST && !stale_q[report_id];

  // first number from lo up to expected that is neither forwarded, open nor reported lost
  function automatic logic [63:0] first_hole(input logic [63:0] lo, input logic [63:0] upto);
    logic [63:0] at;
    bit moved;
    at = lo;
    do begin
      moved = 1'b0;
      foreach (fwd_list[i]) begin
        if (fwd_list[i].lo <= at && at < fwd_list[i].hi) begin
          at = fwd_list[i].hi;
          moved = 1'b1;
        end
      end
      foreach (lost_list[i]) begin
        if (lost_list[i].lo <= at && at < lost_list[i].hi) begin
          at = lost_list[i].hi;
          moved = 1'b1;
        end
      end
      for (int g = 0; g < N; g++) begin
        if (gap_state[g*2+:2] != SFH_GAP_FREE && !stale_q[g] && gap_first[g*64+:64] <= at &&
            at < gap_end[g*64+:64]) begin
          at = gap_end[g*64+:64];
          moved = 1'b1;
        end
      end
    end while (moved && at < upto);
    return at;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_list.delete();
      lost_list.delete();
      frame_list.delete();
      origin_q <= '0;
      origin_valid_q <= 1'b0;
      stale_q <= '0;
      dup_hit_q <= 1'b0;
      outside_hit_q <= 1'b0;
      hole_hit_q <= 1'b0;
      hole_seq_q <= '0;
    end else begin
      logic [63:0] origin;
      logic [63:0] lo;
      logic [63:0] hi;
      logic [63:0] hole;
      bit dup;
      bit outside;

      // the frame decided last cycle is on frm_keep now, and a session frame restarts the ledger
      origin = origin_q;
      dup = 1'b0;
      outside = 1'b0;
      if (frame_new_q && frame_session_q) begin
        origin = frm_first_seq;
        fwd_list.delete();
        lost_list.delete();
      end
      if (frame_new_q) begin
        frame_list.delete();
        for (int j = 0; j < SFH_KEEP_INTERVALS; j++) begin
          lo = frm_first_seq + {48'd0, frm_keep[j*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:16]};
          hi = frm_first_seq + {48'd0, frm_keep[j*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:16]};
          if (lo < hi && frm_keep[j*SFH_KEEP_IV_W+SFH_KIV_CLASS_LSB+:SFH_CLASS_W] != SFH_CLASS_SNAP) begin
            if (span_overlaps(fwd_list, lo, hi)) dup = 1'b1;
            if (lo < origin) outside = 1'b1;
            span_add(fwd_list, lo, hi);
            frame_list.push_back('{lo: lo, hi: hi});
          end
        end
      end

      // everything from the session's first frame up to expected is accounted for
      hole = expected_q;
      if (origin_valid_q || (frame_new_q && frame_session_q)) begin
        if (origin < expected_q) hole = first_hole(origin, expected_q);
      end

      dup_hit_q <= dup;
      outside_hit_q <= outside;
      hole_hit_q <= hole < expected_q;
      hole_seq_q <= hole;

      // a bad verdict takes the cut-through frame back, and reports land in the next cycle
      if (rollback) begin
        foreach (frame_list[i]) span_remove(fwd_list, frame_list[i].lo, frame_list[i].hi);
        frame_list.delete();
      end
      if (lost_take && report_count != '0) begin
        span_add(lost_list, report_first, report_first + {16'd0, report_count});
      end

      origin_q <= origin;
      origin_valid_q <= origin_valid_q || (frame_new_q && frame_session_q);
      for (int g = 0; g < N; g++) begin
        stale_q[g] <= gap_state[g*2+:2] != SFH_GAP_FREE && (session_change || stale_q[g]);
      end
    end
  end

  a_dup_none :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_hit_q)
  else $error("sequence numbers forwarded twice");

  a_dup_inside :
  assert property (@(posedge clk) disable iff (!rst_n) !outside_hit_q)
  else $error("kept interval below the first sequence number of the session");

  a_lost_none :
  assert property (@(posedge clk) disable iff (!rst_n) !hole_hit_q)
  else $error("sequence number %0d below expected neither forwarded, open nor lost", hole_seq_q);

  // frames taken in parts and the delivered map
  localparam int MAP_WORDS = SFH_MAP_ROWS / SFH_MAP_WORD_W;

  wire [SFH_MAP_ROWS-1:0] map_now = sfh_arb.u_gaps.u_map.map_q;
  wire [3:0] gap_mixed_now = sfh_arb.u_gaps.mixed_q;
  wire part_end = issue_end && sfh_arb.ctx_again;
  wire [1:0] part_line = sfh_arb.ctx_line;

  logic [2:0] part_held_q;
  logic [2:0][63:0] part_first_q;
  logic [2:0][8:0] part_start_q;
  logic [2:0][15:0] part_cursor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_held_q <= '0;
      part_first_q <= '0;
      part_start_q <= '0;
      part_cursor_q <= '0;
    end else begin
      for (int l = 0; l < SFH_NUM_LINES; l++) begin
        if (hd_pop[l]) part_held_q[l] <= 1'b0;
      end
      if (part_end) begin
        part_held_q[part_line] <= 1'b1;
        part_first_q[part_line] <= hd_first[part_line*64+:64];
        part_start_q[part_line] <= hd_start[part_line*9+:9];
        part_cursor_q[part_line] <= sfh_arb.u_run.cursor_q[part_line];
      end
    end
  end

  function automatic logic summary_matches(input logic [SFH_MAP_ROWS-1:0] map,
                                           input logic [MAP_WORDS-1:0] any,
                                           input logic [MAP_WORDS-1:0] open);
    logic ok;
    ok = 1'b1;
    for (int w = 0; w < MAP_WORDS; w++) begin
      if (any[w] != |map[w*SFH_MAP_WORD_W+:SFH_MAP_WORD_W]) ok = 1'b0;
      if (open[w] != ~&map[w*SFH_MAP_WORD_W+:SFH_MAP_WORD_W]) ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic mixed_first_clear(input logic [7:0] st, input logic [255:0] first,
                                             input logic [3:0] mixed,
                                             input logic [SFH_MAP_ROWS-1:0] map);
    logic ok;
    ok = 1'b1;
    for (int g = 0; g < SFH_NUM_GAPS; g++) begin
      if (st[g*2+:2] == SFH_GAP_REAL && mixed[g] &&
          map[first[g*64+:SFH_MAP_INDEX_W]]) ok = 1'b0;
    end
    return ok;
  endfunction

  // every fill interval of a part lies on rows not yet delivered
  logic part_clean;

  always_comb begin
    logic [15:0] lo, hi;
    logic [SFH_MAP_INDEX_W-1:0] row;
    part_clean = 1'b1;
    if (d_dispatch && sfh_arb.mix_any) begin
      for (int i = 0; i < SFH_NUM_GAPS; i++) begin
        lo = sfh_arb.dispatch_keep[i*SFH_KEEP_IV_W+SFH_KIV_LO_LSB+:16];
        hi = sfh_arb.dispatch_keep[i*SFH_KEEP_IV_W+SFH_KIV_HI_LSB+:16];
        for (int m = 0; m < 1024; m++) begin
          row = sfh_arb.sel_first[SFH_MAP_INDEX_W-1:0] + lo[SFH_MAP_INDEX_W-1:0] + m[SFH_MAP_INDEX_W-1:0];
          if (m < hi - lo && map_now[row]) part_clean = 1'b0;
        end
      end
    end
  end

  // a frame held for its next part is not popped, and its next part is the same frame
  a_part_not_popped :
  assert property (@(posedge clk) disable iff (!rst_n) part_end |-> hd_pop[part_line] == 1'b0);

  for (genvar l = 0; l < SFH_NUM_LINES; l++) begin : g_part
    a_part_same_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
      part_held_q[l] |-> hd_valid[l] && hd_first[l*64+:64] == part_first_q[l] &&
        hd_start[l*9+:9] == part_start_q[l]);

    // the next part starts past the parts already sent
    a_part_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
      part_held_q[l] && d_dispatch && sel_line == l |->
        sfh_arb.sub_lo >= part_cursor_q[l] && sfh_arb.u_run.cursor_q[l] >= part_cursor_q[l]);
  end

  a_part_clean :
  assert property (@(posedge clk) disable iff (!rst_n) part_clean);

  a_map_summary :
  assert property (@(posedge clk) disable iff (!rst_n) summary_matches(
      map_now, sfh_arb.u_gaps.u_map.any_q, sfh_arb.u_gaps.u_map.open_q
  ));

  a_mixed_first_clear :
  assert property (@(posedge clk) disable iff (!rst_n) mixed_first_clear(
      gap_state, gap_first, gap_mixed_now, map_now
  ));

  // a part with nothing kept moves the cursor on without a dispatch
  a_advance_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_arb.d_advance |=> sfh_arb.u_run.cursor_q[$past(sel_line)] > $past(sfh_arb.cursor));


  // frames and lost reports on their way to the speculation controller
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_arb.u_seq.end_taken |-> sfh_arb.u_seq.fly_q != '0)
  else $error("sfh_arb: the controller took a frame end that was never dispatched");

  assert property (@(posedge clk) disable iff (!rst_n) sfh_arb.u_seq.fly_q != '1)
  else $error("sfh_arb: frames in flight to the controller overflow their count");

  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_arb.u_seq.lost_taken |-> sfh_arb.u_seq.lost_fly_q != '0)
  else $error("sfh_arb: the controller took a lost report that was never sent");

  assert property (@(posedge clk) disable iff (!rst_n) sfh_arb.u_seq.lost_fly_q != '1)
  else $error("sfh_arb: lost reports in flight to the controller overflow their count");

  // the end-of-B-wait compare reads a copy of the held gap's end
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_arb.held_open |-> sfh_arb.u_seq.held_end_q == sfh_arb.held_end)
  else $error("sfh_arb: the copy of the held gap's end differs from the gap table");

  // a snapshot or session hold ends once the controller has taken the frame that set it
  assert property (@(posedge clk) disable iff (!rst_n)
    sfh_arb.u_seq.snap_wait_q <= sfh_arb.u_seq.fly_q && sfh_arb.u_seq.sess_wait_q <= sfh_arb.u_seq.fly_q)
  else $error("sfh_arb: a hold waits for more frames than are in flight");

  // a frame is dropped for the window only against a base that has caught up
  // Lost reports are counted here from their issue to the controller's pulse on spc_taken, a cycle
  // ahead of the arbiter's own count, so a drop inside that margin also fires.
  logic [3:0] lost_way_q;
  logic lost_declared;
  wire window_drop = sfh_arb.d_dropped && !sfh_arb.d_no_entry && !sfh_arb.d_late &&
      sfh_arb.u_sel.sel_sess_cur;
  wire window_hold = sfh_arb.u_seq.sess_wait_q != '0 || sfh_arb.u_seq.snap_wait_q != '0;

  always_comb begin
    lost_declared = 1'b0;
    for (int g = 0; g < SFH_NUM_GAPS; g++)
      if (gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_LOST) lost_declared = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_way_q <= '0;
    end else begin
      lost_way_q <= lost_way_q + 4'(report_take && report_state == SFH_GAP_LOST) -
          4'(sfh_arb.spc_taken[SFH_TAKEN_LOST]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    window_drop |-> !window_hold && !lost_declared && lost_way_q == '0)
  else $error("sfh_arb: frame dropped for the window with a hold %b, a lost entry %b or %0d lost reports on their way",
              window_hold, lost_declared, lost_way_q);

  // with no real gap, a frame opens its gap over the window limit only once the controller has
  // applied every frame sent ahead and no scan or walk holds the base
  logic [7:0] frame_way_q;
  logic real_any;
  wire window_open = sfh_arb.d_open && sfh_arb.u_sel.sel_over_spc;

  always_comb begin
    real_any = 1'b0;
    for (int g = 0; g < SFH_NUM_GAPS; g++)
      if (gap_state[g*SFH_GAP_STATE_W+:SFH_GAP_STATE_W] == SFH_GAP_REAL) real_any = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_way_q <= '0;
    end else begin
      frame_way_q <= frame_way_q + 8'(d_dispatch) - 8'(sfh_arb.spc_taken[SFH_TAKEN_END]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    window_open && !real_any |-> frame_way_q == '0 && sfh_arb.spc_commit == expected_q &&
        !sfh_arb.spc_walks_pending && sfh_arb.spc_walk_low >= sfh_arb.spc_commit)
  else $error("sfh_arb: frame opened its gap over the window limit with %0d frames on their way, C %0d, expected %0d, walk bound %0d, walks pending %b",
              frame_way_q, sfh_arb.spc_commit, expected_q, sfh_arb.spc_walk_low, sfh_arb.spc_walks_pending);

  // the end of B-wait of a gap past the window limit
  // The arbiter registers the compare of the end with its limit, and the hold of the base by a scan
  // or a walk, a cycle before it acts, so both are taken here two cycles before the entry leaves
  // B-wait, against the end the entry has when it leaves.
  logic base_held;
  logic [1:0] base_held_q;
  logic [63:0] limit_q[2];
  logic way_busy_q;

  always_comb base_held = sfh_arb.spc_walks_pending || sfh_arb.spc_walk_low < sfh_arb.spc_commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_held_q <= '0;
      limit_q <= '{default: '0};
      way_busy_q <= 1'b0;
    end else begin
      base_held_q <= {base_held_q[0], base_held};
      limit_q <= '{sfh_arb.spc_lim, limit_q[0]};
      way_busy_q <= lost_way_q != '0 || lost_declared || window_hold || frame_way_q != '0;
    end
  end

  for (genvar g = 0; g < SFH_NUM_GAPS; g++) begin : g_expire
    wire was_held = past_valid_q && gap_state_prev_q[g*2+:2] == SFH_GAP_HELD;
    wire held_lost = was_held && gap_state[g*2+:2] == SFH_GAP_LOST;
    wire held_real = was_held && gap_state[g*2+:2] == SFH_GAP_REAL;
    wire end_over = gap_end_prev_q[g*64+:64] > limit_q[1];

    // lost at once only past the limit, with the base held and nothing on its way
    a_held_lost :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_lost |-> end_over && base_held_q[1] && !way_busy_q &&
          gap_first[g*64+:64] == expected_prev_q && expected_q == gap_end[g*64+:64])
    else $error("sfh_arb: gap entry %0d declared lost as it left B-wait, end over the limit %b, base held %b, items on their way %b",
                g, end_over, base_held_q[1], way_busy_q);

    // real past the limit only with the base at C and nothing on its way
    a_held_real_over :
    assert property (@(posedge clk) disable iff (!rst_n)
      held_real && end_over |-> !base_held_q[1] && !way_busy_q)
    else $error("sfh_arb: gap entry %0d made real over the window limit, base held %b, items on their way %b",
                g, base_held_q[1], way_busy_q);
  end

endmodule
