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
    input logic [  1:0] state_q,
    input logic         ctx_cut_q,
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
    input logic [  6:0] ctx_avail
);

  `include "sfh_params.vh"

  localparam logic [1:0] ST_IDLE = 2'd0;
  localparam int OUT_DEPTH = 4;

  // cut-through frames in flight
  logic cut_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_open_q <= 1'b0;
    end else if (d_dispatch && d_cut) begin
      cut_open_q <= 1'b1;
    end else if (issue_end && ctx_cut_q) begin
      cut_open_q <= 1'b0;
    end
  end

  wire cut_busy = (state_q != ST_IDLE) && ctx_cut_q;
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
    issue_end && ctx_cut_q |-> idx_q >= ctx_avail);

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

endmodule
